// Resets, aborts and faults in each phase of a running step, pnr build
if (1) begin : step_phases
  localparam int SUBJECT = 0;
  localparam int OTHER = 1;
  localparam int HOLD = 12;
  localparam int MEMORY_HOLD = 2_500;
  localparam longint LIMIT = 400_000;

  // Step phases as bnp_top_cov numbers them
  localparam int IDLE = 0;
  localparam int DISPATCHED = 1;
  localparam int WEIGHTS = 2;
  localparam int WRITEBACK = 3;
  string phase_names[4] = '{"idle", "dispatched", "weights", "writeback"};

  // Fault kinds as bnp_top_cov numbers them
  localparam int READ_ERROR = 0;
  localparam int WRITE_ERROR = 1;
  localparam int DENIAL = 2;
  localparam int ROW_FAULT = 3;
  localparam int FIELD_ERROR = 4;
  string fault_names[5] = '{"read error", "write error", "denial", "row fault", "field error"};

  // Jobs of the other tenant
  localparam int OTHER_CLEAN = 0;
  localparam int OTHER_FRAMES = 1;
  localparam int OTHER_ROW = 2;

  // Subject jobs used so far, in case order
  int used = 0;
  byte unsigned other_desc[3][64];

  // Places the subject's next unused descriptor at its ring tail and rings the doorbell
  task automatic post_next(int tenant, output int index);
    int size = list.tenants[list.find_tenant(tenant)].dring_size;
    index = job_index(tenant, used);
    used++;
    place_descriptor(index, tenant, tail[tenant]);
    ring_doorbell(tenant, (tail[tenant] + 1) % size);
  endtask

  // The other tenant's jobs are posted again and again from copies taken at the start, and its
  // records are read here, because the job id repeats and is zero when a descriptor read fails
  task automatic post_other(int job, output addr_t desc);
    int info = list.find_tenant(OTHER);
    desc = list.tenants[info].dring + addr_t'(64 * tail[OTHER]);
    for (int offset = 0; offset < 64; offset++) begin
      mem.image.set_byte(desc + addr_t'(offset), other_desc[job][offset]);
      expected_image.set_byte(desc + addr_t'(offset), other_desc[job][offset]);
    end
    ring_doorbell(OTHER, (tail[OTHER] + 1) % list.tenants[info].dring_size);
  endtask

  task automatic take_other(cpl_t want, bit written);
    int info = list.find_tenant(OTHER);
    int size = list.tenants[info].cring_size;
    logic [31:0] value;
    logic [31:0] want_errors = written ? (want.status != ST_OK ? regs("ERR_JOB_ERROR") : 0) : regs("ERR_CPL_WRITE");
    poll_register(tenant_reg(OTHER, "CRING_PROD"), 32'hFFFF, 32'((consumed[OTHER] + 1) % size), LIMIT,
                  "producer of the other tenant");
    if (written) begin
      cpl_t got = record_at(OTHER, consumed[OTHER]);
      check(got == want, $sformatf("other tenant completed %0h %0d/%0h/%0d/%0d, expected %0h %0d/%0h/%0d/%0d",
                                   got.job_id, got.status, got.field, got.layer, got.frame, want.job_id, want.status,
                                   want.field, want.layer, want.frame));
    end
    expect_err_status(OTHER, want_errors);
    read_tenant(OTHER, "ERR_STATUS", value);
    check(value == want_errors, $sformatf("ERR_STATUS of tenant %0d reads %h, expected %h", OTHER, value, want_errors));
    consumed[OTHER] = (consumed[OTHER] + 1) % size;
    lite.reg_write(tenant_reg(OTHER, "CRING_CONS"), 32'(consumed[OTHER]));
    lite.reg_write(tenant_reg(OTHER, "ERR_STATUS"), 32'h1F);
    lite.reg_write(tenant_reg(OTHER, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
  endtask

  // Idle waits for the gap between the two steps of a job, which the subject's bucket stretches
  task automatic wait_phase(int phase, longint dispatches_before);
    longint start = cycle;
    while (!(int'(cov.phase_now(SUBJECT)) == phase && (phase != IDLE || cov.dispatches > dispatches_before))) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "subject never reached the %s phase", phase_names[phase]);
    end
  endtask

  task automatic clean_run();
    int index;
    post_next(SUBJECT, index);
    expect_plain(index);
    wait_record(job_id_of(index), 16'h1 << SUBJECT, LIMIT);
  endtask

  // A tenant's records are taken until its ring is empty
  task automatic settle(int tenant);
    logic [31:0] value;
    wait_cycles(2_000);
    read_tenant(tenant, "CRING_PROD", value);
    if (int'(value) != consumed[tenant]) take_records(tenant);
  endtask

  // The bucket stretches the idle time between the two steps of a subject job to thousands of
  // cycles, so a reset can be placed there
  bit limited = 1;

  task automatic setup_subject();
    setup_tenant(list.tenants[list.find_tenant(SUBJECT)]);
    limit_subject(limited);
  endtask

  task automatic limit_subject(bit enable);
    limited = enable;
    lite.reg_write(regs("BUCKET_DEPTH", SUBJECT), 32'd1_024);
    lite.reg_write(regs("BUCKET_RATE", SUBJECT), 32'd1_024 | (enable ? regs("BUCKET_LIMIT_EN") : 0));
  endtask

  task automatic setup_both();
    setup_subject();
    setup_tenant(list.tenants[list.find_tenant(OTHER)]);
  endtask

  // Both block resets clear every register, so the rings start again at index zero. A register
  // access presented during the reset must wait for the release edge and then complete.
  task automatic block_reset(bit with_memory);
    logic [31:0] value;
    logic [1:0] resp;
    rst_n = 0;
    if (with_memory) axi_rst_n = 0;
    repeat (HOLD - 3) @(negedge clk);
    fork
      if (with_memory) lite.read(17'(regs("QUANTUM")), value, resp, 1);
      else lite.write(17'(regs("QUANTUM")), 32'd2_000, resp, 4'hF, 1);
    join_none
    repeat (3) @(negedge clk);
    rst_n = 1;
    axi_rst_n = 1;
    wait fork;
    check(resp == 2'b00, $sformatf("register access held by the reset answered %0d", resp));
    foreach (tail[tenant]) begin
      tail[tenant] = 0;
      consumed[tenant] = 0;
    end
    setup_both();
  endtask

  // A job with a burst in flight at the memory-side reset ends with a bus error in its own
  // layer and frame; one without may run to the end
  task automatic memory_reset(int index);
    int unsigned job_id = job_id_of(index);
    bit had_traffic = bursts_open(SUBJECT) > 0;
    cpl_t got;
    axi_rst_n = 0;
    wait_cycles(MEMORY_HOLD);
    axi_rst_n = 1;
    wait_record(job_id, 16'h1 << SUBJECT, LIMIT);
    got = got_records[job_id];
    if (got.status == ST_OK && !had_traffic) begin
      expect_plain(index);
    end else begin
      cpl_t want;
      want.job_id = job_id;
      want.status = ST_BUS;
      want.field = 0;
      want.layer = 0;
      want.frame = got.frame;
      check(got.frame < 2, $sformatf("job %0h failed at frame %0d of 2", job_id, got.frame));
      want_records[job_id] = want;
      lite.reg_write(tenant_reg(SUBJECT, "ERR_STATUS"), regs("ERR_JOB_ERROR"));
    end
  endtask

  task automatic tenant_reset();
    logic [31:0] value;
    longint start = cycle;
    lite.reg_write(regs("RESET"), 32'h1 << SUBJECT);
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - start > LIMIT) $fatal(1, "IN_RESET never cleared");
    end while (value[SUBJECT]);
    tail[SUBJECT] = 0;
    consumed[SUBJECT] = 0;
    lite.reg_write(tenant_reg(SUBJECT, "INT_ENABLE"), regs("INT_CPL") | regs("INT_ERR"));
  endtask

  // The aborted job ends with status 5 at layer and frame 0, unless it ended first
  task automatic abort(int index);
    int unsigned job_id = job_id_of(index);
    cpl_t got;
    lite.reg_write(regs("ABORT"), 32'h1 << SUBJECT);
    poll_register(regs("HALTED"), 32'h1 << SUBJECT, 32'h1 << SUBJECT, LIMIT, "HALTED");
    wait_record(job_id, 16'h1 << SUBJECT, LIMIT);
    got = got_records[job_id];
    if (got.status == ST_OK) begin
      expect_plain(index);
    end else begin
      cpl_t want;
      want.job_id = job_id;
      want.status = ST_ABORTED;
      want.field = 0;
      want.layer = 0;
      want.frame = 0;
      want_records[job_id] = want;
      lite.reg_write(tenant_reg(SUBJECT, "ERR_STATUS"), regs("ERR_JOB_ERROR"));
    end
    lite.reg_write(regs("ABORT"), 0);
  endtask

  // One reset kind in one phase of a subject job, then a clean job of the subject
  task automatic reset_in_phase(string kind, int phase);
    int index;
    longint dispatches_before = cov.dispatches;
    post_next(SUBJECT, index);
    wait_phase(phase, dispatches_before);
    $display("%s in the %s phase at cycle %0d", kind, phase_names[phase], cycle);
    case (kind)
      "block": block_reset(0);
      "both": block_reset(1);
      "memory": memory_reset(index);
      "tenant": tenant_reset();
      default: abort(index);
    endcase
    clean_run();
  endtask

  // The subject's own output write draws SLVERR, so the error arrives while its step writes back
  task automatic state_write_error();
    int index;
    int unsigned job_id;
    addr_t output_ptr;
    cpl_t want;
    post_next(SUBJECT, index);
    job_id = job_id_of(index);
    output_ptr = model.read_job(list.jobs[index].desc).output_ptr;
    mem.add_error_range(output_ptr, output_ptr + 64 * 32 - 1, 1, 2'b10);
    wait_record(job_id, 16'h1 << SUBJECT, LIMIT);
    mem.error_ranges.delete();
    want.job_id = job_id;
    want.status = ST_BUS;
    want.field = 0;
    want.layer = 0;
    want.frame = 0;
    want_records[job_id] = want;
    lite.reg_write(tenant_reg(SUBJECT, "ERR_STATUS"), regs("ERR_JOB_ERROR"));
    clean_run();
  endtask

  // The other tenant's completion write is held, then answered with SLVERR while the subject's
  // step is in the given phase. The producer index still moves and CPL_WRITE sets.
  task automatic completion_write_error(int phase);
    int subject = -1;
    int info = list.find_tenant(OTHER);
    addr_t ring = list.tenants[info].cring;
    addr_t ring_end = ring + addr_t'(16 * list.tenants[info].cring_size) - 1;
    addr_t desc;
    longint start = cycle;
    longint dispatches_before;
    cpl_t none;
    mem.hold_first = ring;
    mem.hold_last = ring_end;
    mem.hold_writes = 1;
    mem.add_error_range(ring, ring_end, 1, 2'b10);
    post_other(OTHER_CLEAN, desc);
    while (mem.response_queue[COMPLETION_ID].size() == 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "no completion write of tenant %0d", OTHER);
    end
    void'(model.run_job(desc));
    if (phase != IDLE) begin
      dispatches_before = cov.dispatches;
      post_next(SUBJECT, subject);
      expect_plain(subject);
      wait_phase(phase, dispatches_before);
    end
    $display("completion write error in the %s phase at cycle %0d", phase_names[phase], cycle);
    mem.hold_writes = 0;
    take_other(none, 0);
    mem.error_ranges.delete();
    if (subject >= 0) wait_record(job_id_of(subject), 16'h1 << SUBJECT, LIMIT);
  endtask

  // A fault of the other tenant, aimed at a phase of a subject step from the times measured on
  // earlier attempts: the other tenant's doorbell to its fault, and the subject's doorbell to
  // the phase. A fault alone (idle, or a row fault in its own step) needs no subject job.
  longint fault_lead[5] = '{0, 0, 0, 0, 0};
  longint phase_entry[4] = '{-1, -1, -1, -1};
  int offsets[8] = '{20, 60, 0, 100, 40, 150, 10, 200};

  function automatic int faults_seen(int kind);
    int total = 0;
    for (int phase = IDLE; phase <= WRITEBACK; phase++) total += cov.fault_hits[kind][phase];
    return total;
  endfunction

  // Times seen by the watchers of one attempt
  longint entry_seen;
  longint lead_seen;

  task automatic watch_phase(int phase, longint from);
    longint start = cycle;
    while (cycle - start < 20_000) begin
      if (int'(cov.phase_now(SUBJECT)) == phase) begin
        entry_seen = cycle - from;
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic watch_fault(int kind, int seen_before, longint from);
    longint start = cycle;
    while (cycle - start < 20_000) begin
      if (faults_seen(kind) != seen_before) begin
        lead_seen = cycle - from;
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic post_subject(output int subject, output longint posted);
    post_next(SUBJECT, subject);
    expect_plain(subject);
    posted = cycle;
  endtask

  task automatic other_fault(int kind, int phase);
    int info = list.find_tenant(OTHER);
    bit alone = phase == IDLE || (kind == ROW_FAULT && phase == WEIGHTS);
    for (int attempt = 0; attempt < 8 && cov.fault_hits[kind][phase] == 0; attempt++) begin
      int subject = -1;
      int seen_before = faults_seen(kind);
      longint delay = alone || phase_entry[phase] < 0 ? 0 : phase_entry[phase] + offsets[attempt] - fault_lead[kind];
      longint subject_at = -1;
      longint other_at;
      addr_t desc;
      cpl_t want;
      entry_seen = -1;
      lead_seen = -1;
      if (!alone && delay >= 0) begin
        post_subject(subject, subject_at);
        fork
          watch_phase(phase, subject_at);
        join_none
        wait_cycles(delay);
      end
      want.job_id = 0;
      want.status = ST_OK;
      want.field = 0;
      want.layer = 0;
      want.frame = 0;
      if (kind == READ_ERROR) begin
        addr_t slot = list.tenants[info].dring + addr_t'(64 * tail[OTHER]);
        mem.add_error_range(slot, slot + 63, 0, 2'b10);
        want.status = ST_BUS;
      end else if (kind == DENIAL) begin
        addr_t base = list.tenants[info].dring + addr_t'(64 * list.tenants[info].dring_size);
        lite.reg_write(regs("WIN_BASE_LO", OTHER, 0), 32'(base) & 32'hFFFF_FFC0);
        want.status = ST_WINDOW;
      end
      other_at = cycle;
      post_other(kind == ROW_FAULT ? OTHER_ROW : kind == FIELD_ERROR ? OTHER_FRAMES : OTHER_CLEAN, desc);
      fork
        watch_fault(kind, seen_before, other_at);
      join_none
      if (kind == ROW_FAULT || kind == FIELD_ERROR) want = model.run_job(desc);
      if (kind == ROW_FAULT) begin
        job_t job = model.read_job(desc);
        range_t span;
        span.first = job.output_ptr;
        span.last = job.scratch_ptr;
        skip_ranges.push_back(span);
      end
      if (!alone && delay < 0) begin
        wait_cycles(-delay);
        post_subject(subject, subject_at);
        fork
          watch_phase(phase, subject_at);
        join_none
      end
      take_other(want, 1);
      mem.error_ranges.delete();
      if (kind == DENIAL) begin
        lite.reg_write(regs("WIN_BASE_LO", OTHER, 0), 32'(list.tenants[info].window_base) & 32'hFFFF_FFC0);
      end
      if (subject >= 0) wait_record(job_id_of(subject), 16'h1 << SUBJECT, LIMIT);
      wait fork;
      if (lead_seen >= 0) fault_lead[kind] = lead_seen;
      if (entry_seen >= 0) phase_entry[phase] = entry_seen;
      $display("%s aimed at the %s phase with delay %0d: lead %0d, entry %0d, %0d hits", fault_names[kind],
               phase_names[phase], delay, lead_seen, entry_seen, cov.fault_hits[kind][phase]);
      if (alone) break;
    end
  endtask

  // Both tenants' jobs at once under heavy back-pressure, so the DMA holds its client ports
  task automatic stalls();
    int subject[3];
    int info = list.find_tenant(OTHER);
    int size = list.tenants[list.find_tenant(SUBJECT)].dring_size;
    addr_t desc;
    cpl_t want;
    mem.latency_min = 1;
    mem.latency_max = 40;
    mem.write_latency_min = -1;
    mem.write_latency_max = -1;
    mem.backpressure_pct = 90;
    lite.backpressure_max = 12;
    foreach (subject[job]) begin
      subject[job] = job_index(SUBJECT, used);
      used++;
      place_descriptor(subject[job], SUBJECT, (tail[SUBJECT] + job) % size);
      expect_plain(subject[job]);
    end
    ring_doorbell(SUBJECT, (tail[SUBJECT] + 3) % size);
    post_other(OTHER_CLEAN, desc);
    want = model.run_job(desc);
    take_other(want, 1);
    foreach (subject[job]) wait_record(job_id_of(subject[job]), 16'h1 << SUBJECT, LIMIT);
    mem.backpressure_pct = 0;
    lite.backpressure_max = 3;
  endtask

  task automatic test_step_phases();
    string kinds[5] = '{"block", "both", "memory", "tenant", "abort"};
    watchdog_limit = 8_000_000;
    settings_from_plusargs();
    load_case("step_phases");
    mem.latency_min = 150;
    mem.latency_max = 250;
    mem.write_latency_min = 200;
    mem.write_latency_max = 300;
    mem.backpressure_pct = 0;
    foreach (other_desc[job]) begin
      addr_t desc = list.jobs[job_index(OTHER, job)].desc;
      foreach (other_desc[job][offset]) other_desc[job][offset] = mem.image.get_byte(desc + addr_t'(offset));
    end
    reset_block();
    check_identity();
    irq_mon.allowed = (16'h1 << SUBJECT) | (16'h1 << OTHER);
    setup_both();
    clean_run();

    // Resets and aborts, each in every phase
    foreach (kinds[kind]) begin
      for (int phase = IDLE; phase <= WRITEBACK; phase++) reset_in_phase(kinds[kind], phase);
    end

    // Write errors: the subject's own output, then the other tenant's completion record
    state_write_error();
    for (int phase = IDLE; phase <= WRITEBACK; phase++) completion_write_error(phase);

    // Faults of the other tenant against the subject's phases, with the subject's bucket off and
    // a fixed latency, so one attempt predicts the next
    limit_subject(0);
    mem.latency_min = 200;
    mem.latency_max = 200;
    mem.write_latency_min = 300;
    mem.write_latency_max = 300;
    for (int phase = IDLE; phase <= WRITEBACK; phase++) begin
      other_fault(READ_ERROR, phase);
      other_fault(DENIAL, phase);
      other_fault(FIELD_ERROR, phase);
    end
    other_fault(ROW_FAULT, WEIGHTS);
    other_fault(ROW_FAULT, WRITEBACK);
    stalls();

    settle(SUBJECT);
    check_outcome('0);
    check(mem.protocol_errors == 0, "AXI4 protocol errors");
    finish("step_phases");
  endtask
end
