// Completion record writes: after the job's responses, ahead of the producer, and lost in a
// memory-side reset, pnr build
if (1) begin : record_write
  localparam int TENANT = 7;
  localparam int FIRST_JOBS = 4;
  localparam longint LIMIT = 400_000;
  localparam int HELD_CYCLES = 3_000;
  localparam int MEMORY_RESET_CYCLES = 64;
  localparam int AFTER_LOSS = 20_000;

  // Every write of a job lies inside what the model writes for it, and must have its B response
  // before the job's record goes out
  task automatic check_writes_before_record(int index);
    range_t spans[$];
    int unsigned job_id = job_id_of(index);
    longint record_cycle = record_aw_cycle(record_addr(TENANT, job_id));
    int writes = 0;
    longint last_b = -1;
    job_written(list.jobs[index].desc, spans);
    check(record_cycle >= 0, $sformatf("no record write seen for job %0h", job_id));
    foreach (write_log[entry]) begin
      if (write_log[entry].id == COMPLETION_ID || !in_spans(write_log[entry].addr, write_log[entry].len, spans)) continue;
      if (write_log[entry].aw_cycle > record_cycle) continue;
      writes++;
      if (write_log[entry].b_cycle > last_b) last_b = write_log[entry].b_cycle;
      check(write_log[entry].b_cycle < record_cycle,
            $sformatf("job %0h: record written at %0d, before the B of its write at %h (AW %0d, B %0d)", job_id,
                      record_cycle, write_log[entry].addr, write_log[entry].aw_cycle, write_log[entry].b_cycle));
    end
    foreach (writes_waiting[id]) begin
      foreach (writes_waiting[id][entry]) begin
        if (in_spans(writes_waiting[id][entry].addr, writes_waiting[id][entry].len, spans)) begin
          check(0, $sformatf("job %0h: write at %h still open after its record", job_id, writes_waiting[id][entry].addr));
        end
      end
    end
    check(writes > 0, $sformatf("job %0h: no write of the job seen before its record", job_id));
    $display("job %0h: %0d writes answered by cycle %0d, record written at %0d", job_id, writes, last_b, record_cycle);
  endtask

  // Waits until the tenant's record write has its data in the memory, with the response held
  task automatic await_held_record(string what);
    longint start = cycle;
    while (!(writes_waiting[COMPLETION_ID].size() != 0 && mem.response_queue[COMPLETION_ID].size() != 0)) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "%s: no completion write of tenant %0d", what, TENANT);
    end
  endtask

  task automatic test_record_write();
    int info;
    int index;
    int unsigned job_id;
    addr_t ring_first;
    addr_t ring_last;
    addr_t slot_addr;
    longint unsigned stale;
    longint release_cycle;
    logic [31:0] value;
    cpl_t rerun;
    int late_records;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("slverr_ordering");
    mem.latency_min = 20;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(TENANT);
    setup_tenant(list.tenants[info], 4);
    irq_mon.allowed = 16'h1 << TENANT;
    ring_first = list.tenants[info].cring;
    ring_last = ring_first + addr_t'(16 * list.tenants[info].cring_size) - 1;

    // Clean jobs on four stream groups at once, each record after all of its own writes
    for (int slot = 0; slot < FIRST_JOBS; slot++) expect_plain(job_index(TENANT, slot));
    ring_doorbell(TENANT, FIRST_JOBS);
    collect_tenant(TENANT, FIRST_JOBS, LIMIT);
    for (int slot = 0; slot < FIRST_JOBS; slot++) check_writes_before_record(job_index(TENANT, slot));

    // A record whose B is held: the producer, CPL and irq wait for it
    index = job_index(TENANT, FIRST_JOBS);
    job_id = job_id_of(index);
    expect_plain(index);
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
    mem.hold_first = ring_first;
    mem.hold_last = ring_last;
    mem.hold_writes = 1;
    ring_doorbell(TENANT, FIRST_JOBS + 1);
    await_held_record("held B");
    wait_cycles(HELD_CYCLES);
    read_tenant(TENANT, "CRING_PROD", value);
    check(value == 32'(consumed[TENANT]), $sformatf("held B: CRING_PROD reads %0d with the record's B held %0d cycles",
                                                    value, HELD_CYCLES));
    read_tenant(TENANT, "INT_STATUS", value);
    check(value == 0, $sformatf("held B: INT_STATUS reads %h with the record's B held", value));
    check(irq[TENANT] === 1'b0, "held B: irq high with the record's B held");
    mem.hold_writes = 0;
    wait_record(job_id, 16'h1 << TENANT, LIMIT);
    check_writes_before_record(index);

    // A memory-side reset with the next record's data in and its B held. The record is lost with
    // the memory, the producer still moves once, CPL_WRITE sets, and no second record follows.
    index = job_index(TENANT, FIRST_JOBS + 1);
    job_id = job_id_of(index);
    rerun = model.run_job(list.jobs[index].desc);
    check(rerun.status == ST_OK, "model fails the job whose record is lost");
    want_charge[TENANT] += model.charge;
    slot_addr = record_slot(TENANT, consumed[TENANT]);
    stale = mem.image.read_le(slot_addr, 8);
    mem.hold_writes = 1;
    ring_doorbell(TENANT, FIRST_JOBS + 2);
    await_held_record("memory-side reset");
    wait_cycles(100);
    axi_rst_n = 0;
    wait_cycles(MEMORY_RESET_CYCLES);
    mem.hold_writes = 0;
    axi_rst_n = 1;
    release_cycle = cycle;
    poll_register(tenant_reg(TENANT, "CRING_PROD"), 32'hFFFF, 32'(consumed[TENANT] + 1), LIMIT,
                  "CRING_PROD after a memory-side reset took the record write");
    wait_cycles(AFTER_LOSS);
    read_tenant(TENANT, "CRING_PROD", value);
    check(value == 32'(consumed[TENANT] + 1), $sformatf("CRING_PROD reads %0d %0d cycles after the lost record, expected %0d",
                                                        value, AFTER_LOSS, consumed[TENANT] + 1));
    late_records = 0;
    foreach (completion_aws[entry]) if (completion_aws[entry].cycle >= release_cycle) late_records++;
    check(late_records == 0, $sformatf("%0d completion writes after the memory-side reset for one lost record",
                                       late_records));
    check(mem.image.read_le(slot_addr, 8) == stale, "lost record reached memory");
    expect_err_status(TENANT, regs("ERR_CPL_WRITE"));
    expect_tenant(TENANT, "ERR_STATUS", want_err_status[TENANT]);
    read_tenant(TENANT, "INT_STATUS", value);
    check(value[1] == 1'b1, $sformatf("INT_STATUS reads %h after the lost record", value));
    check_counter(TENANT, "ERRORS_LO", 0);
    consumed[TENANT]++;
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), 32'(consumed[TENANT]));
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), regs("ERR_CPL_WRITE"));
    $display("memory-side reset: record of job %0h lost, producer moved once", job_id);

    // The tenant goes on with the next slot of its completion ring
    index = job_index(TENANT, FIRST_JOBS + 2);
    expect_plain(index);
    ring_doorbell(TENANT, FIRST_JOBS + 3);
    wait_record(job_id_of(index), 16'h1 << TENANT, LIMIT);
    check_writes_before_record(index);

    check_outcome('0);
    expect_tenant(TENANT, "ERR_STATUS", 0);
    expect_tenant(TENANT, "DRING_HEAD", FIRST_JOBS + 3);
    check_counter(TENANT, "ARRAY_CYCLES_LO", want_charge[TENANT]);
    check_counter(TENANT, "ERRORS_LO", 0);
    check_counter(TENANT, "DENIALS_LO", 0);
    finish("record_write");
  endtask
end
