// Interrupt causes masked one at a time, ERR raised again while its cause is still set, pnr build
if (1) begin : irq_masks
  localparam int TENANT = 6;
  localparam int NEIGHBOUR = 7;
  localparam longint LIMIT = 200_000;

  int next_slot = 0;
  int ring_size;
  int record_ring_size;
  longint errors_count = 0;

  // The line must stay low while every pending cause is masked
  bit irq_barred = 0;
  longint barred_cycles = 0;

  always @(posedge clk) begin
    if (irq_barred) begin
      barred_cycles++;
      check(irq[TENANT] !== 1'b1, $sformatf("irq of tenant %0d high at cycle %0d with its causes masked", TENANT,
                                            cycle));
    end
  end

  // Posts the next job of the ring, made invalid by a zero frame count when asked
  task automatic post_job(bit invalid, output int unsigned job_id);
    int index = job_index(TENANT, next_slot);
    if (invalid) begin
      mem.image.write_le(list.jobs[index].desc + 6, 1, 0);
      expected_image.write_le(list.jobs[index].desc + 6, 1, 0);
    end
    expect_plain(index);
    check((want_records[job_id_of(index)].status != ST_OK) == invalid,
          $sformatf("reference model ends job %0h with status %0d", job_id_of(index),
                    want_records[job_id_of(index)].status));
    if (invalid) errors_count++;
    job_id = job_id_of(index);
    next_slot++;
    ring_doorbell(TENANT, next_slot % ring_size);
  endtask

  task automatic set_enable(logic [31:0] bits);
    lite.reg_write(tenant_reg(TENANT, "INT_ENABLE"), bits);
    wait_cycles(4);
  endtask

  task automatic expect_irq(bit want, string what);
    wait_cycles(4);
    check(irq[TENANT] === want, $sformatf("%s: irq is %b, expected %b", what, irq[TENANT], want));
  endtask

  task automatic expect_int_status(logic [31:0] want, string what);
    logic [31:0] value;
    read_tenant(TENANT, "INT_STATUS", value);
    check(value == want, $sformatf("%s: INT_STATUS reads %h, expected %h", what, value, want));
  endtask

  task automatic wait_irq(string what);
    bit seen;
    irq_mon.wait_high(TENANT, LIMIT, seen);
    check(seen, $sformatf("%s: irq did not rise in %0d cycles", what, LIMIT));
  endtask

  task automatic dropped_doorbell(int value);
    lite.reg_write(tenant_reg(TENANT, "DRING_TAIL"), 32'(value));
    expect_err_status(TENANT, regs("ERR_DB_RANGE"));
    errors_count++;
  endtask

  task automatic test_irq_masks();
    int unsigned job_id;
    logic [31:0] cpl = regs("INT_CPL");
    logic [31:0] err = regs("INT_ERR");
    logic [31:0] value;
    longint start;
    int info;
    int last;

    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("irq_masks");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(TENANT);
    ring_size = list.tenants[info].dring_size;
    record_ring_size = list.tenants[info].cring_size;
    irq_mon.allowed = 16'h1 << TENANT;
    setup_tenant(list.tenants[info]);

    // An idle neighbour with both causes enabled must never interrupt
    lite.reg_write(tenant_reg(NEIGHBOUR, "INT_ENABLE"), cpl | err);

    // ERR alone: clean records set CPL and leave the line low
    set_enable(err);
    irq_barred = 1;
    post_job(0, job_id);
    post_job(0, job_id);
    poll_register(tenant_reg(TENANT, "CRING_PROD"), 32'hFFFF, 2, LIMIT, "two clean records");
    wait_cycles(20);
    expect_int_status(cpl, "two clean records with ERR enabled");
    irq_barred = 0;
    take_records(TENANT);
    expect_irq(0, "INT_STATUS cleared");

    // An error record sets ERR beside CPL, and clearing ERR alone drops the line
    post_job(1, job_id);
    wait_irq("error record with ERR enabled");
    expect_int_status(cpl | err, "error record with ERR enabled");
    expect_tenant(TENANT, "ERR_STATUS", regs("ERR_JOB_ERROR"));
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), err);
    expect_irq(0, "ERR cleared with CPL pending and masked");
    expect_int_status(cpl, "ERR cleared");
    expect_tenant(TENANT, "ERR_STATUS", regs("ERR_JOB_ERROR"));

    // A second error record sets ERR again while JOB_ERROR is still set
    post_job(1, job_id);
    wait_irq("second error record with JOB_ERROR still set");
    expect_int_status(cpl | err, "second error record");
    take_records(TENANT);
    expect_irq(0, "INT_STATUS cleared after the error records");

    // A dropped doorbell sets ERR, and so does the next one while DB_RANGE is still set
    dropped_doorbell(ring_size);
    expect_irq(1, "DB_RANGE with ERR enabled");
    expect_int_status(err, "DB_RANGE");
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), err);
    expect_irq(0, "ERR cleared after DB_RANGE");
    dropped_doorbell(ring_size + 3);
    expect_irq(1, "second DB_RANGE with DB_RANGE still set");
    expect_int_status(err, "second DB_RANGE");
    expect_tenant(TENANT, "ERR_STATUS", regs("ERR_JOB_ERROR") | regs("ERR_DB_RANGE"));
    expect_tenant(TENANT, "DRING_TAIL", next_slot);
    check_counter(TENANT, "ERRORS_LO", errors_count);
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), err);
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'h1F);
    expect_irq(0, "every cause cleared");

    // CPL alone: a dropped doorbell and a dropped consumer index set ERR and leave the line low
    set_enable(cpl);
    irq_barred = 1;
    dropped_doorbell(ring_size);
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), 32'(record_ring_size));
    expect_err_status(TENANT, regs("ERR_CONS_RANGE"));
    wait_cycles(20);
    expect_int_status(err, "DB_RANGE and CONS_RANGE with CPL enabled");
    expect_tenant(TENANT, "ERR_STATUS", regs("ERR_DB_RANGE") | regs("ERR_CONS_RANGE"));
    irq_barred = 0;

    // A clean record interrupts through CPL, and clearing CPL alone drops the line
    post_job(0, job_id);
    wait_irq("clean record with CPL enabled");
    expect_int_status(cpl | err, "clean record with ERR pending");
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), cpl);
    expect_irq(0, "CPL cleared with ERR pending and masked");
    expect_int_status(err, "CPL cleared");

    // An error record interrupts through its CPL
    post_job(1, job_id);
    wait_irq("error record with CPL enabled");
    expect_int_status(cpl | err, "error record with CPL enabled");
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), cpl);
    expect_irq(0, "CPL of the error record cleared");

    // Enables changed while ERR is pending
    set_enable(err);
    expect_irq(1, "ERR enabled while pending");
    set_enable(0);
    expect_irq(0, "both enables cleared while ERR is pending");
    set_enable(cpl);
    expect_irq(0, "CPL enabled while only ERR is pending");
    set_enable(cpl | err);
    expect_irq(1, "both enabled while ERR is pending");
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), err);
    expect_irq(0, "ERR cleared with both enabled");
    expect_int_status(0, "every cause cleared");
    take_records(TENANT);
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'h1F);

    // A tenant reset clears the causes and the enables, and the line with them
    post_job(1, job_id);
    wait_irq("error record before the tenant reset");
    take_records(TENANT);
    dropped_doorbell(ring_size);
    expect_irq(1, "DB_RANGE before the tenant reset");
    lite.reg_write(regs("RESET"), 32'h1 << TENANT);
    start = cycle;
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - start > LIMIT) $fatal(1, "IN_RESET never cleared");
    end while (value[TENANT]);
    irq_barred = 1;
    expect_irq(0, "after the tenant reset");
    expect_int_status(0, "after the tenant reset");
    expect_tenant(TENANT, "ERR_STATUS", 0);
    expect_tenant(TENANT, "INT_ENABLE", 0);
    tail[TENANT] = 0;
    consumed[TENANT] = 0;

    // A clean job from ring index 0 with both causes enabled again
    irq_barred = 0;
    set_enable(cpl | err);
    last = job_index(TENANT, next_slot);
    place_descriptor(last, TENANT, 0);
    expect_plain(last);
    next_slot++;
    ring_doorbell(TENANT, 1);
    wait_record(job_id_of(last), 16'h1 << TENANT, LIMIT);
    expect_irq(0, "after the last record was taken");

    check(next_slot == list.jobs.size(), $sformatf("%0d of %0d jobs posted", next_slot, list.jobs.size()));
    check_outcome('0);
    expect_tenant(TENANT, "DRING_HEAD", 1);
    check_counter(TENANT, "JOBS_LO", next_slot);
    check_counter(TENANT, "ERRORS_LO", errors_count);
    check_counter(NEIGHBOUR, "JOBS_LO", 0);
    check(barred_cycles > 1000, $sformatf("the line was held low for only %0d cycles", barred_cycles));
    $display("irq_masks: %0d jobs, %0d counted errors, %0d cycles with every pending cause masked", next_slot,
             errors_count, barred_cycles);
    finish("irq_masks");
  endtask
end
