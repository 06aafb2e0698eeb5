// Faults on an engine-1 cell in mid-step, each with the other tenant's step queued behind, and a
// fault in a step queued behind a running one, pnr build
if (1) begin : engine_faults
  localparam int FAULTY = 3;
  localparam int CLEAN = 8;
  localparam int FAULT_CELL = 61;
  localparam int ABORT_CELL = 41;
  localparam int LSTM_GATES = 4;
  localparam int CELLS = 63;
  localparam int WEIGHT_ID = 1;
  localparam longint LIMIT = 1_000_000;

  localparam int BUS_ERROR = 0;
  localparam int ROW_FAULT = 1;
  localparam int ABORT = 2;
  localparam int BEHIND = 3;
  int FAULT_STATUS[3] = '{ST_BUS, ST_FORMAT, ST_ABORTED};
  string scenario_names[3] = '{"SLVERR on an engine-1 cell", "row fault in an engine-1 row", "tenant abort"};

  // Groups each engine has taken in the scenario, and what the first fault found
  int scenario = -1;
  longint engine_groups[2] = '{0, 0};
  bit fault_seen[3] = '{0, 0, 0};
  longint fault_cycle[3];
  longint groups_at_fault[3][2];
  bit clean_behind[3] = '{0, 0, 0};
  int tags_at_fault[3][2];
  int phases_at_fault[3][2];
  int units_at_fault[3][2];

  // The queued step's SLVERR beat, the decoder's report of it, and the groups the engines
  // took of the other tenant's running step after the beat arrived
  longint behind_beat_cycle = -1;
  longint behind_report_cycle = -1;
  int behind_tag = -1;
  longint behind_older_groups = 0;
  longint behind_failed_groups = 0;

  // A step of the clean tenant dispatched after the oldest step of the faulty one, in flight
  function automatic bit clean_step_behind();
    longint faulty_order = -1;
    bit found = 0;
    for (int tag = 0; tag < $size(cov.live); tag++) begin
      if (cov.live[tag] && int'(cov.step_tenant[tag]) == FAULTY &&
          (faulty_order < 0 || cov.step_order[tag] < faulty_order)) begin
        faulty_order = cov.step_order[tag];
      end
    end
    for (int tag = 0; tag < $size(cov.live); tag++) begin
      if (cov.live[tag] && int'(cov.step_tenant[tag]) == CLEAN && cov.step_order[tag] > faulty_order) found = 1;
    end
    return faulty_order >= 0 && found;
  endfunction

  function automatic void mark_fault(int kind);
    if (scenario != kind || fault_seen[kind]) return;
    fault_seen[kind] = 1;
    fault_cycle[kind] = cycle;
    groups_at_fault[kind] = engine_groups;
    tags_at_fault[kind] = deal_tag_now;
    phases_at_fault[kind] = deal_phase_now;
    units_at_fault[kind] = deal_unit_now;
    clean_behind[kind] = clean_step_behind();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.grp[0].valid && dut.grp[0].ready) engine_groups[0]++;
      if (dut.grp[1].valid && dut.grp[1].ready) engine_groups[1]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00 && m_axi_rid == 4'(WEIGHT_ID)) mark_fault(BUS_ERROR);
      if (dut.step_wdec.done_valid && int'(dut.step_wdec.done_status) == ST_FORMAT) mark_fault(ROW_FAULT);
      if (scenario == BEHIND && behind_beat_cycle < 0 && m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00 &&
          m_axi_rid == 4'(WEIGHT_ID)) begin
        behind_beat_cycle = cycle;
      end
      if (scenario == BEHIND && behind_beat_cycle >= 0) begin
        for (int engine = 0; engine < 2; engine++) begin
          automatic bit taken = engine == 0 ? dut.grp[0].valid && dut.grp[0].ready : dut.grp[1].valid && dut.grp[1].ready;
          automatic int tag = engine == 0 ? int'(dut.grp[0].group.tag) : int'(dut.grp[1].group.tag);
          if (taken && int'(cov.step_tenant[tag]) == CLEAN) behind_older_groups++;
          if (taken && int'(cov.step_tenant[tag]) == FAULTY) behind_failed_groups++;
        end
      end
      if (scenario == BEHIND && behind_tag < 0 && dut.step_wdec.done_valid &&
          int'(dut.step_wdec.done_status) == ST_BUS) begin
        behind_report_cycle = cycle;
        behind_tag = int'(dut.step_wdec.done_tag);
      end
    end
  end

  // Address of the beat holding the middle group of a row of the job's gate matrix
  function automatic addr_t row_beat(int index, int row);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = model.read_layer(job.model_ptr + 64);
    int per_row = (layer.k_x + layer.k_h) / LANES;
    int per_beat = 512 / (16 * LANES);
    return layer.gate_wptr + addr_t'(64 * ((row * per_row + per_row / 2) / per_beat));
  endfunction

  // The faulty tenant's step is dispatched before the clean tenant's doorbell, so the clean
  // tenant's first step is picked while it runs and waits behind it
  task automatic start_scenario(int kind);
    longint start = cycle;
    scenario = kind;
    engine_groups = '{0, 0};
    ring_doorbell(FAULTY, kind + 1);
    while (int'(cov.phase_now(FAULTY)) == 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "%s: faulty tenant's step never dispatched", scenario_names[kind]);
    end
    ring_doorbell(CLEAN, kind + 1);
  endtask

  task automatic finish_scenario(int kind);
    int faulty_job = job_index(FAULTY, kind);
    int clean_job = job_index(CLEAN, kind);
    wait_record(job_id_of(faulty_job), (16'h1 << FAULTY) | (16'h1 << CLEAN), LIMIT);
    wait_record(job_id_of(clean_job), (16'h1 << FAULTY) | (16'h1 << CLEAN), LIMIT);
    check(fault_seen[kind], $sformatf("%s: the fault never happened", scenario_names[kind]));
    check(want_records.exists(job_id_of(faulty_job)), $sformatf("%s: the model gives no record for job %0h",
                                                                scenario_names[kind], job_id_of(faulty_job)));
    if (want_records.exists(job_id_of(faulty_job))) begin
      cpl_t want = want_records[job_id_of(faulty_job)];
      cpl_t got = got_records[job_id_of(faulty_job)];
      check(want.status == FAULT_STATUS[kind] && got == want,
            $sformatf("%s: job %0h completed %0d/%0h/%0d/%0d, the model gives %0d/%0h/%0d/%0d", scenario_names[kind],
                      got.job_id, got.status, got.field, got.layer, got.frame, want.status, want.field, want.layer,
                      want.frame));
      $display("%s: job %0h completed %0d/%0h/%0d/%0d (status/field/layer/frame), the model gives %0d/%0h/%0d/%0d",
               scenario_names[kind], got.job_id, got.status, got.field, got.layer, got.frame, want.status, want.field,
               want.layer, want.frame);
    end
    check(groups_at_fault[kind][0] > 0 && groups_at_fault[kind][1] > 0,
          $sformatf("%s: engines had taken %0d and %0d groups at the fault", scenario_names[kind],
                    groups_at_fault[kind][0], groups_at_fault[kind][1]));
    check(clean_behind[kind], $sformatf("%s: no step of tenant %0d queued behind the faulty step", scenario_names[kind],
                                        CLEAN));

    // Both engines inside the same step's gate matrix, each on a cell of its own in mid-matrix
    check(tags_at_fault[kind][0] == tags_at_fault[kind][1] && phases_at_fault[kind][0] == 0 &&
          phases_at_fault[kind][1] == 0 && units_at_fault[kind][0] != units_at_fault[kind][1] &&
          units_at_fault[kind][0] % 2 == 0 && units_at_fault[kind][1] % 2 == 1 && units_at_fault[kind][0] > 0 &&
          units_at_fault[kind][1] > 1 && units_at_fault[kind][0] < CELLS - 1 && units_at_fault[kind][1] < CELLS - 1,
          $sformatf("%s: engines at tag %0d phase %0d cell %0d and tag %0d phase %0d cell %0d", scenario_names[kind],
                    tags_at_fault[kind][0], phases_at_fault[kind][0], units_at_fault[kind][0],
                    tags_at_fault[kind][1], phases_at_fault[kind][1], units_at_fault[kind][1]));
    $display("%s at cycle %0d: engines had taken %0d and %0d groups and were at cells %0d and %0d of step tag %0d, clean step queued behind %0d",
             scenario_names[kind], fault_cycle[kind], groups_at_fault[kind][0], groups_at_fault[kind][1],
             units_at_fault[kind][0], units_at_fault[kind][1], tags_at_fault[kind][0], clean_behind[kind]);
  endtask

  task automatic test_engine_faults();
    range_t none[$];
    range_t failing[$];
    range_t beat;
    int index;
    longint start;
    addr_t abort_beat;
    int seen;
    bit reached = 0;
    cpl_t aborted;
    watchdog_limit = 4_000_000;
    settings_from_plusargs();
    deal_checks = 1;
    load_case("engine_faults");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    setup_tenant(list.tenants[list.find_tenant(FAULTY)]);
    setup_tenant(list.tenants[list.find_tenant(CLEAN)]);
    irq_mon.allowed = (16'h1 << FAULTY) | (16'h1 << CLEAN);
    for (int kind = 0; kind < 3; kind++) expect_plain(job_index(CLEAN, kind));

    // SLVERR on a weight beat in the middle of an engine-1 cell, gate f
    index = job_index(FAULTY, BUS_ERROR);
    beat.first = row_beat(index, LSTM_GATES * FAULT_CELL + 1);
    beat.last = beat.first + 64;
    failing.push_back(beat);
    mem.add_error_range(beat.first, beat.last - 1, 0, 2'b10);
    expect_job(index, none, failing);
    start_scenario(BUS_ERROR);
    finish_scenario(BUS_ERROR);
    mem.error_ranges.delete();

    // Row fault planted by the compressor in gate g of the same engine-1 cell
    expect_plain(job_index(FAULTY, ROW_FAULT));
    start_scenario(ROW_FAULT);
    finish_scenario(ROW_FAULT);

    // Abort once the weight reads have passed an engine-1 cell in the middle of the matrix
    index = job_index(FAULTY, ABORT);
    abort_beat = row_beat(index, LSTM_GATES * ABORT_CELL);
    seen = weight_reads.size();
    start_scenario(ABORT);
    start = cycle;
    while (!reached) begin
      @(negedge clk);
      for (; seen < weight_reads.size(); seen++) begin
        if (weight_reads[seen].tenant == FAULTY && weight_reads[seen].addr >= abort_beat) reached = 1;
      end
      if (cycle - start > LIMIT) $fatal(1, "weight reads never reached cell %0d", ABORT_CELL);
    end
    mark_fault(ABORT);
    lite.reg_write(regs("ABORT"), 32'h1 << FAULTY);
    poll_register(regs("HALTED"), 32'h1 << FAULTY, 32'h1 << FAULTY, LIMIT, "HALTED");
    aborted.job_id = job_id_of(index);
    aborted.status = ST_ABORTED;
    aborted.field = 0;
    aborted.layer = 0;
    aborted.frame = 0;
    want_records[aborted.job_id] = aborted;
    want_jobs[FAULTY]++;
    forget_job(index);
    finish_scenario(ABORT);
    lite.reg_write(regs("ABORT"), 0);

    // SLVERR on the second weight beat of a step queued behind the other tenant's long step,
    // arriving while the engines still take the running step's groups. The failed step's
    // groups must be dropped without disturbing the running step. Whether any of them was in
    // a group queue at the drop is not visible at the ports. The tenant's abort has been
    // cleared, which resumes it.
    index = job_index(FAULTY, BEHIND);
    expect_plain(job_index(CLEAN, BEHIND));
    failing.delete();
    beat.first = row_beat(index, 0);
    beat.last = beat.first + 64;
    failing.push_back(beat);
    mem.add_error_range(beat.first, beat.last - 1, 0, 2'b10);
    expect_job(index, none, failing);
    scenario = BEHIND;
    ring_doorbell(CLEAN, BEHIND + 1);
    start = cycle;
    while (int'(cov.phase_now(CLEAN)) == 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "clean tenant's long step never dispatched");
    end
    ring_doorbell(FAULTY, BEHIND + 1);
    wait_record(job_id_of(index), (16'h1 << FAULTY) | (16'h1 << CLEAN), LIMIT);
    wait_record(job_id_of(job_index(CLEAN, BEHIND)), (16'h1 << FAULTY) | (16'h1 << CLEAN), LIMIT);
    mem.error_ranges.delete();
    check(want_records.exists(job_id_of(index)) && want_records[job_id_of(index)].status == ST_BUS &&
          got_records[job_id_of(index)] == want_records[job_id_of(index)],
          $sformatf("queued step's bus error: job %0h completed with status %0d", job_id_of(index),
                    got_records[job_id_of(index)].status));
    check(behind_beat_cycle >= 0 && behind_report_cycle > behind_beat_cycle && behind_older_groups > 0,
          $sformatf("queued step's bus error: SLVERR beat at cycle %0d, decoder report at %0d, %0d groups of the running step taken after the beat",
                    behind_beat_cycle, behind_report_cycle, behind_older_groups));
    $display("queued step's bus error: SLVERR beat at cycle %0d, decoder report for tag %0d at %0d, then %0d groups of the running step and %0d of the failed one taken",
             behind_beat_cycle, behind_tag, behind_report_cycle, behind_older_groups, behind_failed_groups);

    check_outcome(16'h1 << CLEAN);
    deal_report("engine_faults");
    finish("engine_faults");
  endtask
end
