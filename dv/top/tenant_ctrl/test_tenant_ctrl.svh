// Drain, abort and reset of tenants beside one that runs throughout, pnr build
if (1) begin : tenant_ctrl
  localparam int KEEPER = 0;
  localparam int DRAINED_TENANT = 5;
  localparam int ABORTED_TENANT = 10;
  localparam int RESET_TENANT = 13;
  localparam int KEEPER_JOBS = 12;
  localparam int DRAIN_JOBS = 6;
  localparam int ABORT_JOBS = 5;

  function automatic int records_of(int tenant);
    int count = 0;
    foreach (list.jobs[index]) begin
      if (list.jobs[index].tenant == tenant && got_records.exists(list.jobs[index].job_id)) count++;
    end
    return count;
  endfunction

  task automatic take_until(int tenant, int count, longint limit);
    longint start = cycle;
    while (records_of(tenant) < count) begin
      if (cycle - start > limit) $fatal(1, "tenant %0d has %0d of %0d records", tenant, records_of(tenant), count);
      collect_tenant(tenant, 1, limit);
    end
  endtask

  task automatic test_tenant_ctrl();
    logic [31:0] value;
    logic [31:0] head_at_drain;
    logic [31:0] head_drained;
    logic [31:0] head_halted;
    logic [15:0] everyone;
    int aborted;
    int spare;
    longint reset_cycle;
    longint drained_cycle;
    longint start;

    watchdog_limit = 4_000_000;
    settings_from_plusargs();
    load_case("tenant_ctrl");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    foreach (list.tenants[index]) setup_tenant(list.tenants[index], 4);
    everyone = (16'h1 << KEEPER) | (16'h1 << DRAINED_TENANT) | (16'h1 << ABORTED_TENANT) | (16'h1 << RESET_TENANT);
    irq_mon.allowed = everyone;
    for (int slot = 0; slot < KEEPER_JOBS; slot++) expect_plain(job_index(KEEPER, slot));
    ring_doorbell(KEEPER, KEEPER_JOBS);

    // Drain: the jobs in the slots finish, nothing new is fetched
    for (int slot = 0; slot < DRAIN_JOBS; slot++) expect_plain(job_index(DRAINED_TENANT, slot));
    ring_doorbell(DRAINED_TENANT, DRAIN_JOBS);
    poll_register(tenant_reg(DRAINED_TENANT, "DRING_HEAD"), 32'hFFFF, 2, 200_000, "head before drain");
    lite.reg_write(regs("DRAIN"), 32'h1 << DRAINED_TENANT);
    read_tenant(DRAINED_TENANT, "DRING_HEAD", head_at_drain);
    poll_register(regs("DRAINED"), 32'h1 << DRAINED_TENANT, 32'h1 << DRAINED_TENANT, 400_000, "DRAINED");
    read_tenant(DRAINED_TENANT, "DRING_HEAD", head_drained);
    check(head_drained <= head_at_drain + 1 && head_drained < DRAIN_JOBS,
          $sformatf("head moved from %0d to %0d under drain", head_at_drain, head_drained));
    drained_cycle = cycle;
    expect_tenant(DRAINED_TENANT, "CRING_PROD", head_drained);
    poll_register(tenant_reg(DRAINED_TENANT, "CRING_PROD"), 32'hFFFF, head_drained, 100_000, "producer under drain");
    $display("drain: head %0d at DRAIN, %0d at DRAINED, producer there %0d cycles after DRAINED read", head_at_drain,
             head_drained, cycle - drained_cycle);
    wait_cycles(20_000);
    expect_tenant(DRAINED_TENANT, "DRING_HEAD", head_drained);
    expect_tenant(DRAINED_TENANT, "CRING_PROD", head_drained);
    lite.reg_read(regs("DRAINED"), value);
    check(value == 32'h1 << DRAINED_TENANT, $sformatf("DRAINED reads %h while drained", value));
    lite.reg_write(regs("DRAIN"), 0);
    lite.reg_read(regs("DRAINED"), value);
    check(value == 0, $sformatf("DRAINED reads %h after DRAIN cleared", value));
    take_until(DRAINED_TENANT, DRAIN_JOBS, 600_000);

    // Abort: the jobs in the slots end with status 5, the rest wait for the abort to clear
    ring_doorbell(ABORTED_TENANT, ABORT_JOBS);
    poll_register(tenant_reg(ABORTED_TENANT, "DRING_HEAD"), 32'hFFFF, 2, 200_000, "head before abort");
    start = cycle;
    do begin
      lite.reg_read(tenant_reg(ABORTED_TENANT, "ARRAY_CYCLES_LO"), value);
      if (cycle - start > 200_000) $fatal(1, "aborted tenant never dispatched");
    end while (value == 0);
    lite.reg_write(regs("ABORT"), 32'h1 << ABORTED_TENANT);
    poll_register(regs("HALTED"), 32'h1 << ABORTED_TENANT, 32'h1 << ABORTED_TENANT, 400_000, "HALTED");
    read_tenant(ABORTED_TENANT, "DRING_HEAD", head_halted);
    check(head_halted == 2, $sformatf("aborted tenant fetched %0d jobs", head_halted));
    take_until(ABORTED_TENANT, int'(head_halted), 100_000);
    wait_cycles(20_000);
    expect_tenant(ABORTED_TENANT, "DRING_HEAD", head_halted);
    aborted = 0;
    for (int slot = 0; slot < int'(head_halted); slot++) begin
      automatic int index = job_index(ABORTED_TENANT, slot);
      automatic cpl_t got = got_records[job_id_of(index)];
      if (got.status == ST_ABORTED) begin
        check(got.field == 0, $sformatf("aborted job %0h has field %0h", got.job_id, got.field));
        want_records[got.job_id] = got;
        want_jobs[ABORTED_TENANT]++;
        forget_job(index);
        aborted++;
      end else begin
        expect_plain(index);
      end
    end
    check(aborted >= 1, "no job ended with status 5");
    lite.reg_write(regs("ABORT"), 0);
    wait_cycles(20);
    lite.reg_read(regs("HALTED"), value);
    check(value == 0, $sformatf("HALTED reads %h after ABORT cleared", value));
    for (int slot = int'(head_halted); slot < ABORT_JOBS; slot++) expect_plain(job_index(ABORTED_TENANT, slot));
    take_until(ABORTED_TENANT, ABORT_JOBS, 800_000);

    // Reset with the tenant's writes waiting for long B responses
    ring_doorbell(RESET_TENANT, 2);
    mem.write_latency_min = 2000;
    mem.write_latency_max = 2500;
    start = cycle;
    while (writes_open[RESET_TENANT] == 0) begin
      @(negedge clk);
      if (cycle - start > 400_000) $fatal(1, "reset tenant never had a write open");
    end
    wait_cycles(20);
    lite.reg_write(regs("RESET"), 32'h1 << RESET_TENANT);
    reset_cycle = cycle;
    lite.reg_read(regs("IN_RESET"), value);
    check(value == 32'h1 << RESET_TENANT, $sformatf("IN_RESET reads %h with writes open", value));
    expect_slverr_read(tenant_reg(RESET_TENANT, "CRING_PROD"), "page in reset");
    expect_slverr_write(tenant_reg(RESET_TENANT, "DRING_TAIL"), 1, "page in reset");
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - reset_cycle > 200_000) $fatal(1, "IN_RESET never cleared");
      if (value[RESET_TENANT]) continue;
      check(bursts_open(RESET_TENANT) == 0, $sformatf("IN_RESET cleared with %0d reads and %0d writes open",
                                                     reads_open[RESET_TENANT], writes_open[RESET_TENANT]));
    end while (value[RESET_TENANT]);
    $display("reset of tenant %0d took %0d cycles", RESET_TENANT, cycle - reset_cycle);
    check(cycle - reset_cycle > 1000, "IN_RESET cleared before the long B responses could return");
    mem.write_latency_min = -1;
    mem.write_latency_max = -1;
    expect_tenant(RESET_TENANT, "DRING_HEAD", 0);
    expect_tenant(RESET_TENANT, "DRING_TAIL", 0);
    expect_tenant(RESET_TENANT, "CRING_PROD", 0);
    expect_tenant(RESET_TENANT, "CRING_CONS", 0);
    expect_tenant(RESET_TENANT, "INT_STATUS", 0);
    expect_tenant(RESET_TENANT, "ERR_STATUS", 0);
    expect_tenant(RESET_TENANT, "INT_ENABLE", 0);
    expect_tenant(RESET_TENANT, "DRING_SIZE", list.tenants[list.find_tenant(RESET_TENANT)].dring_size);
    check_counter(RESET_TENANT, "JOBS_LO", 0);
    forget_job(job_index(RESET_TENANT, 0));
    forget_job(job_index(RESET_TENANT, 1));
    foreach (completion_aws[index]) begin
      check(completion_aws[index].tenant != RESET_TENANT, "completion written for a job killed by reset");
    end

    // The tenant works again from ring index 0
    consumed[RESET_TENANT] = 0;
    spare = job_index(RESET_TENANT, 2);
    place_descriptor(spare, RESET_TENANT, 0);
    expect_plain(spare);
    lite.reg_write(tenant_reg(RESET_TENANT, "INT_ENABLE"), regs("INT_CPL") | regs("INT_ERR"));
    ring_doorbell(RESET_TENANT, 1);
    wait_record(job_id_of(spare), 16'h1 << RESET_TENANT, 400_000);

    // The keeper runs to its end, bit-exact
    take_until(KEEPER, KEEPER_JOBS, 2_000_000);
    check_outcome((16'h1 << KEEPER) | (16'h1 << DRAINED_TENANT));

    // The reset tenant keeps the charge of its killed steps, so only its other counters are exact
    expect_tenant(RESET_TENANT, "ERR_STATUS", 0);
    expect_tenant(RESET_TENANT, "DRING_HEAD", 1);
    check_counter(RESET_TENANT, "JOBS_LO", 1);
    check_counter(RESET_TENANT, "ERRORS_LO", 0);
    check_counter(RESET_TENANT, "DENIALS_LO", 0);
    finish("tenant_ctrl");
  endtask
end
