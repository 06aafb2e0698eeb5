// Faults on an engine-1 cell in mid-step, each with the other tenant's step queued behind, pnr build
if (1) begin : engine_faults
  localparam int FAULTY = 3;
  localparam int CLEAN = 8;
  localparam int FAULT_CELL = 61;
  localparam int ABORT_CELL = 41;
  localparam int LSTM_GATES = 4;
  localparam int WEIGHT_ID = 1;
  localparam longint LIMIT = 1_000_000;

  localparam int BUS_ERROR = 0;
  localparam int ROW_FAULT = 1;
  localparam int ABORT = 2;
  string scenario_names[3] = '{"SLVERR on an engine-1 cell", "row fault in an engine-1 row", "tenant abort"};

  // Groups each engine has taken in the scenario, and what the first fault found
  int scenario = -1;
  longint engine_groups[2] = '{0, 0};
  bit fault_seen[3] = '{0, 0, 0};
  longint fault_cycle[3];
  longint groups_at_fault[3][2];
  bit clean_behind[3] = '{0, 0, 0};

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
    clean_behind[kind] = clean_step_behind();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.grp[0].valid && dut.grp[0].ready) engine_groups[0]++;
      if (dut.grp[1].valid && dut.grp[1].ready) engine_groups[1]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00 && m_axi_rid == 4'(WEIGHT_ID)) mark_fault(BUS_ERROR);
      if (dut.step_wdec.done_valid && int'(dut.step_wdec.done_status) == ST_FORMAT) mark_fault(ROW_FAULT);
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
    check(groups_at_fault[kind][0] > 0 && groups_at_fault[kind][1] > 0,
          $sformatf("%s: engines had taken %0d and %0d groups at the fault", scenario_names[kind],
                    groups_at_fault[kind][0], groups_at_fault[kind][1]));
    check(clean_behind[kind], $sformatf("%s: no step of tenant %0d queued behind the faulty step", scenario_names[kind],
                                        CLEAN));
    $display("%s at cycle %0d: engines had taken %0d and %0d groups, clean step queued behind %0d",
             scenario_names[kind], fault_cycle[kind], groups_at_fault[kind][0], groups_at_fault[kind][1],
             clean_behind[kind]);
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

    check_outcome(16'h1 << CLEAN);
    finish("engine_faults");
  endtask
end
