// Corner cases of the requirements, one part after another with a block reset between, pnr build
if (1) begin : corner
  `include "bnp_corner_bench.svh"

  // A window that ends on the last byte of a burst
  task automatic window_edge();
    int info = list.find_tenant(WINDOW_EDGE);
    addr_t base = list.tenants[info].window_base;
    addr_t limit = list.tenants[info].window_limit;
    range_t window;
    range_t lowered;
    range_t none[$];
    int pass_index = job_index(WINDOW_EDGE, 0);
    int shifted_index = job_index(WINDOW_EDGE, 1);
    int lowered_index = job_index(WINDOW_EDGE, 2);
    int part_start = reads_issued.size();
    int lowered_start;
    int edge_bursts = 0;
    layer_t layer = layer_of(pass_index, 0);
    logic [31:0] value;

    begin_case("window_edge", 16'h1 << WINDOW_EDGE);
    lite.reg_read(regs("WIN_LIMIT_LO", WINDOW_EDGE, 0), value);
    check(value == 32'(limit), $sformatf("%s: WIN_LIMIT_LO reads %h, expected %h", case_name, value, 32'(limit)));
    check(layer.gate_wptr + addr_t'(weight_bytes(layer)) - 1 == limit, "window_edge: weights do not end on the limit");
    window.first = base;
    window.last = limit + 1;

    // Weights whose last burst ends on the limit
    expect_job(pass_index, '{window}, none);
    check(want_records[job_id_of(pass_index)].status == ST_OK, "window_edge: model denies the weights at the limit");
    ring_doorbell(WINDOW_EDGE, 1);
    await_record(job_id_of(pass_index), 16'h1 << WINDOW_EDGE, 200_000);
    for (int index = part_start; index < reads_issued.size(); index++) begin
      if (reads_issued[index].last == limit) edge_bursts++;
    end
    $display("%s: %0d read bursts ended on the window limit %h", case_name, edge_bursts, limit);
    check(edge_bursts == 2, $sformatf("%s: %0d read bursts ended on the limit, expected one per frame", case_name,
                                      edge_bursts));

    // The same weights one beat up: the last burst starts on the byte past the limit
    expect_job(shifted_index, '{window}, none);
    check(want_records[job_id_of(shifted_index)].status == ST_WINDOW && want_records[job_id_of(shifted_index)].field == 0,
          "window_edge: model gives no window denial for the shifted weights");
    ring_doorbell(WINDOW_EDGE, 2);
    await_record(job_id_of(shifted_index), 16'h1 << WINDOW_EDGE, 200_000);

    // The first weights again under a limit one 64-byte unit lower
    lite.reg_write(regs("WIN_LIMIT_LO", WINDOW_EDGE, 0), 32'(limit - 64) & 32'hFFFF_FFC0);
    lowered.first = base;
    lowered.last = limit + 1 - 64;
    lowered_start = reads_issued.size();
    expect_job(lowered_index, '{lowered}, none);
    check(want_records[job_id_of(lowered_index)].status == ST_WINDOW, "window_edge: model gives no denial under the lowered limit");
    ring_doorbell(WINDOW_EDGE, 3);
    await_record(job_id_of(lowered_index), 16'h1 << WINDOW_EDGE, 200_000);

    for (int index = part_start; index < reads_issued.size(); index++) begin
      addr_t in_force = index < lowered_start ? limit : limit - 64;
      if (reads_issued[index].first >= base && reads_issued[index].first < base + 64'h1000_0000) begin
        check(reads_issued[index].last <= in_force, $sformatf("%s: read burst %h..%h past the limit %h reached the bus",
                                                               case_name, reads_issued[index].first,
                                                               reads_issued[index].last, in_force));
      end
    end
    check_counter(WINDOW_EDGE, "DENIALS_LO", 2);
    check_counter(WINDOW_EDGE, "ERRORS_LO", 2);
    check_counter(WINDOW_EDGE, "JOBS_LO", 3);
    check_case(16'h1 << WINDOW_EDGE, 16'h0);
    end_case();
  endtask

  // SLVERR on a beat in the middle of a row of layer 1, frame 2
  task automatic slverr_mid_row();
    logic [15:0] both = (16'h1 << SLVERR_SUBJECT) | (16'h1 << SLVERR_NEIGHBOUR);
    int failing = job_index(SLVERR_SUBJECT, 0);
    int other = job_index(SLVERR_SUBJECT, 1);
    job_t job = model.read_job(list.jobs[failing].desc);
    layer_t first_layer = layer_of(failing, 0);
    layer_t layer = layer_of(failing, FAIL_LAYER);
    int groups_per_row = (layer.k_x + layer.k_h) / LANES;
    int groups_per_beat = 512 / (16 * LANES);
    int row = FAIL_BEAT * groups_per_beat / groups_per_row;
    bnp_mem_image clean;
    cpl_t record;
    addr_t first;
    addr_t last;
    int differing;
    bit error_seen;

    begin_case("slverr_mid_row", both);
    mem.latency_min = 20;
    mem.latency_max = 150;
    mem.backpressure_pct = 10;
    check(FAIL_BEAT * groups_per_beat % groups_per_row != 0, "slverr_mid_row: the error beat starts a row");
    $display("%s: beat %0d of layer %0d starts at group %0d of row %0d (%0d groups a row)", case_name, FAIL_BEAT,
             FAIL_LAYER, FAIL_BEAT * groups_per_beat % groups_per_row, row, groups_per_row);

    // Fault-free outputs of the failing job, for the steps that finish before the fault
    clean = predict(failing, expected_image, 0, 0);
    forget_job(failing);
    record.job_id = job_id_of(failing);
    record.status = ST_BUS;
    record.field = 0;
    record.layer = FAIL_LAYER;
    record.frame = FAIL_FRAME;
    want_records[record.job_id] = record;
    want_jobs[SLVERR_SUBJECT]++;
    expect_plain(other);
    for (int slot = 0; slot < 4; slot++) expect_plain(job_index(SLVERR_NEIGHBOUR, slot));

    // The error range goes live once frames 0 and 1 of layer 1 have requested their last beat
    arm_watch = layer.gate_wptr + addr_t'(weight_bytes(layer)) - 64;
    arm_after = FAIL_FRAME;
    arm_passes = 0;
    arm_first = layer.gate_wptr + addr_t'(64 * FAIL_BEAT);
    arm_last = arm_first + 63;
    armed = 0;
    arm_enabled = 1;
    ring_doorbell(SLVERR_NEIGHBOUR, 4);
    ring_doorbell(SLVERR_SUBJECT, 2);
    await_record(job_id_of(failing), both, 1_000_000);
    arm_enabled = 0;
    mem.error_ranges.delete();
    check(armed, $sformatf("%s: the error range never went live", case_name));
    error_seen = 0;
    foreach (error_beats[index]) begin
      if (error_beats[index].addr == arm_first && error_beats[index].cycle >= armed_cycle) error_seen = 1;
    end
    check(error_seen, $sformatf("%s: no SLVERR beat returned at %h", case_name, arm_first));

    // Steps of the failing job that finished before the fault are kept
    first = job.output_ptr;
    last = first + addr_t'(64 * FAIL_FRAME * model.output_width(layer));
    differing = span_differences(first, last, clean);
    check(differing == 0, $sformatf("%s: %0d bytes of layer 1 frames 0 and 1 differ", case_name, differing));
    first = job.scratch_ptr;
    last = first + addr_t'(64 * (FAIL_FRAME + 1) * model.output_width(first_layer));
    differing = span_differences(first, last, clean);
    check(differing == 0, $sformatf("%s: %0d bytes of layer 0 frames 0 to 2 differ", case_name, differing));

    await_tenant_records(SLVERR_SUBJECT, 2, 1_000_000);
    await_tenant_records(SLVERR_NEIGHBOUR, 4, 1_000_000);
    check_counter(SLVERR_SUBJECT, "ERRORS_LO", 1);
    check_counter(SLVERR_SUBJECT, "JOBS_LO", 2);
    check_counter(SLVERR_SUBJECT, "DENIALS_LO", 0);
    check_case(both, 16'h1 << SLVERR_NEIGHBOUR);
    end_case();
  endtask

  // State carried from one job to the next on a stream group
  task automatic state_carry();
    int first_job = job_index(CARRY, 0);
    int second_job = job_index(CARRY, 1);
    int third_job = job_index(CARRY, 2);
    bnp_mem_image initial_state = expected_image.copy();
    bnp_mem_image zero_state;
    bnp_mem_image stale_state;
    bnp_mem_image carried;
    longint unsigned all = (longint'(1) << STREAMS) - 1;
    job_t second = model.read_job(list.jobs[second_job].desc);
    longint first_record;
    longint second_input_read;
    int differing;

    begin_case("state_carry", 16'h1 << CARRY);
    check(second.reset == 0 && model.read_job(list.jobs[third_job].desc).reset == CARRY_RESET_MASK,
          "state_carry: reset masks of the case");

    // Predictions that the second job must not match: zero state, and the state before the first job
    expect_plain(first_job);
    zero_state = predict(second_job, expected_image, 1, all);
    stale_state = predict(second_job, initial_state, 0, 0);
    expect_plain(second_job);
    differing = frame_zero_differences(second_job, expected_image, zero_state, all);
    $display("%s: second job frame 0 differs from a zero start in %0d bytes", case_name, differing);
    check(differing > 0, "state_carry: carried state gives the same frame 0 as a zero start");
    differing = frame_zero_differences(second_job, expected_image, stale_state, all);
    $display("%s: second job frame 0 differs from a start on the state before the first job in %0d bytes", case_name,
             differing);
    check(differing > 0, "state_carry: the first job leaves the second job's frame 0 unchanged");

    // The third job resets some streams, which must not see the carried state
    carried = predict(third_job, expected_image, 1, 0);
    expect_plain(third_job);
    differing = frame_zero_differences(third_job, expected_image, carried, CARRY_RESET_MASK);
    $display("%s: third job frame 0 of the reset streams differs from the carried prediction in %0d bytes", case_name,
             differing);
    check(differing > 0, "state_carry: reset streams give the same frame 0 as carried state");
    check(frame_zero_differences(third_job, expected_image, carried, all & ~CARRY_RESET_MASK) == 0,
          "state_carry: streams outside the reset mask differ from the carried prediction");

    ring_doorbell(CARRY, 3);
    await_tenant_records(CARRY, 3, 600_000);

    // Frame 0 of the second and third jobs against the model seeded by the job before
    differing = frame_zero_differences(second_job, mem.image, expected_image, all);
    check(differing == 0, $sformatf("%s: %0d bytes of the second job's frame 0 differ", case_name, differing));
    differing = frame_zero_differences(third_job, mem.image, expected_image, all);
    check(differing == 0, $sformatf("%s: %0d bytes of the third job's frame 0 differ", case_name, differing));

    // The second job starts after the first job's record
    first_record = record_aw_cycle(record_addr(CARRY, job_id_of(first_job)));
    second_input_read = -1;
    foreach (reads_issued[index]) begin
      if (reads_issued[index].first == second.input_ptr && second_input_read < 0) second_input_read = reads_issued[index].cycle;
    end
    check(first_record >= 0 && second_input_read > first_record,
          $sformatf("%s: second job read its input at %0d, first record written at %0d", case_name, second_input_read,
                    first_record));
    check_case(16'h1 << CARRY, 16'h1 << CARRY);
    end_case();
  endtask

  // Cell state past both rails
  task automatic cell_saturation();
    int index = job_index(SATURATION, 0);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = layer_of(index, 0);
    addr_t cells = job.state_ptr + addr_t'(64 * model.recurrent_width(layer));
    int high = 0;
    int low = 0;

    begin_case("cell_saturation", 16'h1 << SATURATION);
    expect_plain(index);
    for (int cell_index = 0; cell_index < layer.cells; cell_index++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        int value = int'($signed(16'(expected_image.read_le(cells + addr_t'(128 * cell_index + 2 * stream), 2))));
        if (value == 32767) high++;
        if (value == -32768) low++;
      end
    end
    $display("%s: the model ends with %0d cell values at 32767 and %0d at -32768", case_name, high, low);
    check(high > 0 && low > 0, "cell_saturation: the model does not end on both rails");
    ring_doorbell(SATURATION, 1);
    await_record(job_id_of(index), 16'h1 << SATURATION, 300_000);
    check_case(16'h1 << SATURATION, 16'h1 << SATURATION);
    end_case();
  endtask

  // A tenant holding a ready step set to weight 0 in mid-run, then back
  task automatic weight_zero();
    logic [15:0] both = (16'h1 << ZERO_WEIGHT) | (16'h1 << KEEPER);
    logic [31:0] zero_count;
    logic [31:0] keeper_count;
    logic [31:0] value;
    logic [31:0] shared_start;
    longint shared_cycle;
    longint shared_rate_start;
    longint alone_cycle;
    logic [31:0] alone_start;
    logic [31:0] keeper_before;
    longint start;
    real shared_rate;
    real alone_rate;
    longint keeper_steps;

    begin_case("weight_zero", both);
    for (int slot = 0; slot < 2; slot++) begin
      expect_plain(job_index(ZERO_WEIGHT, slot));
      expect_plain(job_index(KEEPER, slot));
    end
    ring_doorbell(ZERO_WEIGHT, 2);
    ring_doorbell(KEEPER, 2);

    // Both share the array for a while
    start = cycle;
    do begin
      read_tenant(ZERO_WEIGHT, "ARRAY_CYCLES_LO", zero_count);
      if (cycle - start > 200_000) break;
    end while (zero_count < 2 * SMALL_STEP);
    read_tenant(KEEPER, "ARRAY_CYCLES_LO", shared_start);
    shared_cycle = cycle;
    wait_cycles(20_000);
    read_tenant(KEEPER, "ARRAY_CYCLES_LO", keeper_count);
    shared_rate = real'(keeper_count - shared_start) / real'(cycle - shared_cycle);

    // Weight 0: nothing more of the tenant is dispatched, and the keeper runs at least as fast
    lite.reg_write(regs("WEIGHT", ZERO_WEIGHT), 0);
    read_tenant(ZERO_WEIGHT, "ARRAY_CYCLES_LO", zero_count);
    read_tenant(KEEPER, "ARRAY_CYCLES_LO", alone_start);
    alone_cycle = cycle;
    while (cycle - alone_cycle < 30_000) begin
      read_tenant(ZERO_WEIGHT, "ARRAY_CYCLES_LO", value);
      check(value == zero_count, $sformatf("%s: weight-0 tenant charged %0d more cycles at %0d", case_name,
                                           value - zero_count, cycle));
      if (value != zero_count) break;
      wait_cycles(200);
    end
    read_tenant(KEEPER, "ARRAY_CYCLES_LO", keeper_count);
    alone_rate = real'(keeper_count - alone_start) / real'(cycle - alone_cycle);
    $display("%s: keeper charged %0.3f array cycles a cycle beside the tenant, %0.3f with it at weight 0", case_name,
             shared_rate, alone_rate);
    check(alone_rate >= shared_rate, $sformatf("%s: keeper slowed from %0.3f to %0.3f", case_name, shared_rate,
                                               alone_rate));
    check(!got_records.exists(job_id_of(job_index(ZERO_WEIGHT, 0))) &&
          !got_records.exists(job_id_of(job_index(ZERO_WEIGHT, 1))),
          "weight_zero: a job of the weight-0 tenant completed, so it held no ready step");
    expect_tenant(ZERO_WEIGHT, "DRING_HEAD", 2);

    // Back at its weight it waits for at most one step of the keeper. The keeper's count is read
    // before the write, so steps it had in flight may be counted too.
    read_tenant(KEEPER, "ARRAY_CYCLES_LO", keeper_before);
    lite.reg_write(regs("WEIGHT", ZERO_WEIGHT), 32'(WEIGHT) | (32'((65536 + WEIGHT / 2) / WEIGHT) << regs("WEIGHT_RWEIGHT_SHIFT")));
    start = cycle;
    do begin
      read_tenant(ZERO_WEIGHT, "ARRAY_CYCLES_LO", value);
      read_tenant(KEEPER, "ARRAY_CYCLES_LO", keeper_count);
      if (cycle - start > 100_000) break;
    end while (value == zero_count);
    keeper_steps = longint'(keeper_count - keeper_before) / SMALL_STEP;
    $display("%s: dispatched again after %0d cycles and %0d steps of the keeper", case_name, cycle - start, keeper_steps);
    check(value != zero_count, $sformatf("%s: not dispatched 100,000 cycles after its weight came back", case_name));
    check(keeper_steps <= 1, $sformatf("%s: waited %0d steps of the keeper after its weight came back", case_name,
                                       keeper_steps));

    await_tenant_records(ZERO_WEIGHT, 2, 1_000_000);
    await_tenant_records(KEEPER, 2, 1_000_000);
    check_case(both, both);
    end_case();
  endtask

  task automatic test_corner();
    watchdog_limit = 6_000_000;
    settings_from_plusargs();
    load_case("corner");
    window_edge();
    slverr_mid_row();
    state_carry();
    cell_saturation();
    weight_zero();
    if (failed_cases.size() != 0) begin
      string names = "";
      foreach (failed_cases[index]) names = {names, " ", failed_cases[index]};
      $display("failed cases:%s", names);
    end
    finish("corner");
  endtask
end
