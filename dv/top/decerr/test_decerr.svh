// DECERR on a weight read, a descriptor read, a state write and a record write, pnr build
if (1) begin : decerr
  localparam int SUBJECT = 2;
  localparam int NEIGHBOUR = 7;
  localparam int FIRST_BAD_BEAT = 40;
  localparam longint LIMIT = 1_000_000;
  localparam logic [1:0] DECERR = 2'b11;

  function automatic range_t weight_beats(int index, int first_beat, int beats);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = model.read_layer(job.model_ptr + 64);
    range_t span;
    span.first = layer.gate_wptr + addr_t'(64 * first_beat);
    span.last = span.first + addr_t'(64 * beats);
    return span;
  endfunction

  function automatic cpl_t bus_error_record(int unsigned job_id);
    cpl_t record;
    record.job_id = job_id;
    record.status = ST_BUS;
    record.field = 0;
    record.layer = 0;
    record.frame = 0;
    return record;
  endfunction

  task automatic test_decerr();
    logic [15:0] both;
    range_t failing[$];
    range_t span;
    int long_job;
    int short_job;
    int moved_job;
    int info;
    addr_t slot_addr;
    addr_t state_ptr;
    addr_t ring_base;
    addr_t ring_last;
    addr_t record_slot;
    longint unsigned stale;
    cpl_t rerun;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("slverr_ordering");
    mem.latency_min = 20;
    mem.latency_max = 150;
    mem.backpressure_pct = 10;
    reset_block();
    check_identity();
    foreach (list.tenants[index]) setup_tenant(list.tenants[index], 4);
    both = (16'h1 << SUBJECT) | (16'h1 << NEIGHBOUR);
    irq_mon.allowed = both;
    foreach (list.jobs[index]) check(list.jobs[index].job_id != 0, "a job of the case has ID 0");
    info = list.find_tenant(SUBJECT);

    // Two weight beats of the long job answer DECERR, which must end it as a bus error
    long_job = job_index(SUBJECT, 0);
    short_job = job_index(SUBJECT, 1);
    span = weight_beats(long_job, FIRST_BAD_BEAT, 2);
    failing.push_back(span);
    mem.add_error_range(span.first, span.last - 1, 0, DECERR);
    expect_job(long_job, '{window_of(SUBJECT)}, failing);
    check(want_records[job_id_of(long_job)].status == ST_BUS, "model gives no bus error for the long job");
    expect_plain(short_job);
    for (int slot = 0; slot < 4; slot++) expect_plain(job_index(NEIGHBOUR, slot));
    ring_doorbell(NEIGHBOUR, 4);
    ring_doorbell(SUBJECT, 2);
    wait_record(job_id_of(long_job), both, LIMIT);
    wait_record(job_id_of(short_job), both, LIMIT);
    mem.error_ranges.delete();
    check(got_records[job_id_of(long_job)].status == ST_BUS,
          $sformatf("weight read DECERR: job %0h ended with status %0d", job_id_of(long_job),
                    got_records[job_id_of(long_job)].status));

    // The descriptor read of ring entry 2 answers DECERR, so its record carries job ID 0
    moved_job = job_index(SUBJECT, 2);
    slot_addr = list.tenants[info].dring + addr_t'(64 * 2);
    mem.add_error_range(slot_addr, slot_addr + 63, 0, DECERR);
    want_records[0] = bus_error_record(0);
    want_jobs[SUBJECT]++;
    ring_doorbell(SUBJECT, 3);
    collect_tenant(SUBJECT, 1, LIMIT);
    mem.error_ranges.delete();
    check(got_records.exists(0) && got_records[0].status == ST_BUS,
          "descriptor read DECERR: no bus error record with job ID 0");

    // The same job again from entry 3, with the write of its first h column answering DECERR.
    // Step (0, 0) writes that column, so the record names layer 0 and frame 0.
    place_descriptor(moved_job, SUBJECT, 3);
    state_ptr = model.read_job(list.jobs[moved_job].desc).state_ptr;
    mem.add_error_range(state_ptr, state_ptr + 63, 1, DECERR);
    forget_job(moved_job);
    want_records[job_id_of(moved_job)] = bus_error_record(job_id_of(moved_job));
    want_jobs[SUBJECT]++;
    for (int slot = 4; slot < 8; slot++) expect_plain(job_index(NEIGHBOUR, slot));
    ring_doorbell(NEIGHBOUR, 8);
    ring_doorbell(SUBJECT, 4);
    wait_record(job_id_of(moved_job), both, LIMIT);
    mem.error_ranges.delete();
    check(got_records[job_id_of(moved_job)].status == ST_BUS,
          $sformatf("state write DECERR: job %0h ended with status %0d", job_id_of(moved_job),
                    got_records[job_id_of(moved_job)].status));

    wait_records(want_records.size(), both, 2 * LIMIT);
    check_counter(SUBJECT, "ERRORS_LO", 3);
    check_counter(SUBJECT, "JOBS_LO", 4);
    check_counter(SUBJECT, "DENIALS_LO", 0);

    // A clean rerun of the short job whose record write answers DECERR. The producer index
    // still moves and CPL_WRITE sets, and the record never reaches memory.
    place_descriptor(short_job, SUBJECT, 4);
    rerun = model.run_job(list.jobs[short_job].desc);
    check(rerun.status == ST_OK, "model fails the rerun of the short job");
    ring_base = list.tenants[info].cring;
    ring_last = ring_base + addr_t'(16 * list.tenants[info].cring_size) - 1;
    record_slot = ring_base + addr_t'(16 * consumed[SUBJECT]);
    stale = mem.image.read_le(record_slot, 8);
    mem.add_error_range(ring_base, ring_last, 1, DECERR);
    ring_doorbell(SUBJECT, 5);
    poll_register(tenant_reg(SUBJECT, "CRING_PROD"), 32'hFFFF, 32'(consumed[SUBJECT] + 1), LIMIT,
                  "CRING_PROD after a record write with DECERR");
    mem.error_ranges.delete();
    check(mem.image.read_le(record_slot, 8) == stale, "record with DECERR reached memory");
    expect_err_status(SUBJECT, regs("ERR_CPL_WRITE"));
    expect_tenant(SUBJECT, "ERR_STATUS", want_err_status[SUBJECT]);
    check_counter(SUBJECT, "ERRORS_LO", 3);
    consumed[SUBJECT]++;
    lite.reg_write(tenant_reg(SUBJECT, "CRING_CONS"), 32'(consumed[SUBJECT]));
    lite.reg_write(tenant_reg(SUBJECT, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
    $display("record write DECERR: producer moved, ERR_STATUS %h", want_err_status[SUBJECT]);

    check_outcome(16'h1 << NEIGHBOUR);
    finish("decerr");
  endtask
end
