// Unit test of bnp_sched against a model of the board, fair queueing and completions
module tb_sched;
  import bnp_pkg::*;

  localparam int UNITS = STEP_UNITS;
  localparam int SHARED_UNITS = int'(U_MAC);
  localparam int PICK_WINDOW = 24;
  localparam int HISTORY = 64;
  localparam int KILL_LIMIT = 12;
  localparam int PHASE_LIMIT = 400_000;
  localparam longint FAIR_WINDOW = 200_000;
  localparam int MAX_TENANT_JOBS = 1_000_000;
  localparam logic [VTIME_W-1:0] LAG_LIMIT = VTIME_W'(1) << 46;
  localparam logic [VTIME_W-1:0] HALF_RANGE = VTIME_W'(1) << 47;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Interfaces and design
  bnp_job_if job ();
  bnp_desc_if desc ();
  bnp_cfg_if cfg ();
  bnp_ctrl_if ctrl ();
  bnp_dmactl_if dmactl ();
  bnp_cnt_if cnt ();
  bnp_cpl_if cpl ();
  bnp_step_if step_shared[SHARED_UNITS] ();
  bnp_step_if step_mac[ENGINES] ();
  bnp_step_if step_act[ENGINES] ();
  bnp_step_if step_cell[ENGINES] ();

  bnp_sched u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job),
      .desc      (desc),
      .cfg       (cfg),
      .ctrl      (ctrl),
      .dmactl    (dmactl),
      .cnt       (cnt),
      .cpl       (cpl),
      .step_opbuf(step_shared[U_OPBUF]),
      .step_wdec (step_shared[U_WDEC]),
      .step_mac  (step_mac),
      .step_act  (step_act),
      .step_cell (step_cell),
      .step_state(step_shared[U_STATE])
  );

  // Unit side as arrays
  logic [UNITS-1:0] unit_cmd_ready;
  logic [UNITS-1:0] unit_done_valid;
  logic [UNITS-1:0][TAG_W-1:0] unit_done_tag;
  status_e unit_done_status[UNITS];
  logic [UNITS-1:0] seen_cmd_valid;
  step_cmd_t seen_cmd[UNITS];
  logic [UNITS-1:0] seen_kill_valid;
  logic [UNITS-1:0][TAG_W-1:0] seen_kill_tag;

  for (genvar u = 0; u < SHARED_UNITS; u++) begin : g_shared
    assign step_shared[u].cmd_ready = unit_cmd_ready[u];
    assign step_shared[u].done_valid = unit_done_valid[u];
    assign step_shared[u].done_tag = unit_done_tag[u];
    assign step_shared[u].done_status = unit_done_status[u];
    assign seen_cmd_valid[u] = step_shared[u].cmd_valid;
    assign seen_cmd[u] = step_shared[u].cmd;
    assign seen_kill_valid[u] = step_shared[u].kill_valid;
    assign seen_kill_tag[u] = step_shared[u].kill_tag;
  end

  // Engine e's units at U_MAC, U_ACT and U_CELL plus ENGINE_UNITS * e
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    localparam int MAC = int'(U_MAC) + ENGINE_UNITS * e;
    localparam int ACT = int'(U_ACT) + ENGINE_UNITS * e;
    localparam int CELL = int'(U_CELL) + ENGINE_UNITS * e;

    assign step_mac[e].cmd_ready = unit_cmd_ready[MAC];
    assign step_mac[e].done_valid = unit_done_valid[MAC];
    assign step_mac[e].done_tag = unit_done_tag[MAC];
    assign step_mac[e].done_status = unit_done_status[MAC];
    assign seen_cmd_valid[MAC] = step_mac[e].cmd_valid;
    assign seen_cmd[MAC] = step_mac[e].cmd;
    assign seen_kill_valid[MAC] = step_mac[e].kill_valid;
    assign seen_kill_tag[MAC] = step_mac[e].kill_tag;

    assign step_act[e].cmd_ready = unit_cmd_ready[ACT];
    assign step_act[e].done_valid = unit_done_valid[ACT];
    assign step_act[e].done_tag = unit_done_tag[ACT];
    assign step_act[e].done_status = unit_done_status[ACT];
    assign seen_cmd_valid[ACT] = step_act[e].cmd_valid;
    assign seen_cmd[ACT] = step_act[e].cmd;
    assign seen_kill_valid[ACT] = step_act[e].kill_valid;
    assign seen_kill_tag[ACT] = step_act[e].kill_tag;

    assign step_cell[e].cmd_ready = unit_cmd_ready[CELL];
    assign step_cell[e].done_valid = unit_done_valid[CELL];
    assign step_cell[e].done_tag = unit_done_tag[CELL];
    assign step_cell[e].done_status = unit_done_status[CELL];
    assign seen_cmd_valid[CELL] = step_cell[e].cmd_valid;
    assign seen_cmd[CELL] = step_cell[e].cmd;
    assign seen_kill_valid[CELL] = step_cell[e].kill_valid;
    assign seen_kill_tag[CELL] = step_cell[e].kill_tag;
  end

  // Test settings
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;
  string phase_name = "reset";
  bit phase_run = 1'b0;
  int err_permille = 0;
  int bad_permille = 0;
  int charge_min = 500;
  int charge_max = 1500;
  int latency_div = 100;
  int latency_jitter = 4;
  int latency_cap = 60;
  int big_charge_permille = 0;
  int busy_tail = 20;
  int unit_skew = 0;
  int straggle_permille = 0;
  int straggle_min = 50;
  int straggle_max = 150;
  int idle_engine_permille = 0;
  int cpl_ready_permille = 800;
  bit units_hold = 1'b0;
  int desc_ready_permille = 900;
  int tenant_jobs[TENANTS];
  int tenant_layers_min[TENANTS];
  int tenant_layers_max[TENANTS];
  int tenant_frames_min[TENANTS];
  int tenant_frames_max[TENANTS];
  int tenant_gap_min[TENANTS];
  int tenant_gap_max[TENANTS];
  bit tenant_limited[TENANTS];
  bit tenant_held[TENANTS];
  longint bucket_rate[TENANTS];
  longint bucket_depth[TENANTS];

  // Model of the jobs and the board
  bit job_valid[JOB_SLOTS];
  bit valid_at_edge[JOB_SLOTS];
  // A job that held its slot while its tenant's ABORT was set ends aborted
  bit aborted_m[JOB_SLOTS];
  int unsigned job_id_of[JOB_SLOTS];
  int job_frames_of[JOB_SLOTS];
  int job_layers_of[JOB_SLOTS];
  logic [STREAMS-1:0] job_active_of[JOB_SLOTS];
  logic [STREAMS-1:0] job_reset_of[JOB_SLOTS];
  bit job_stopped[JOB_SLOTS];
  status_e job_err_status[JOB_SLOTS];
  field_e job_err_field[JOB_SLOTS];
  int job_err_layer[JOB_SLOTS];
  int job_err_frame[JOB_SLOTS];
  int frames_done_m[JOB_SLOTS][MAX_LAYERS];
  bit in_flight_m[JOB_SLOTS][MAX_LAYERS];
  layer_entry_t table_m[JOB_SLOTS][MAX_LAYERS];
  bit fetch_free[JOB_SLOTS];
  longint next_job_cycle[TENANTS];
  int unsigned next_job_id = 1;
  int jobs_started = 0;
  int jobs_ended = 0;
  int jobs_failed = 0;
  int jobs_aborted = 0;
  int late_aborts = 0;
  int jobs_silent = 0;

  // Model of the tags
  bit tag_busy_m[STEP_TAGS];
  int tag_slot_m[STEP_TAGS];
  int tag_layer_m[STEP_TAGS];
  int tag_frame_m[STEP_TAGS];
  bit [UNITS-1:0] tag_reported_m[STEP_TAGS];
  bit tag_failed_m[STEP_TAGS];
  bit tag_killed_m[STEP_TAGS];
  longint tag_free_cycle[STEP_TAGS];
  int tag_kill_wait[STEP_TAGS];

  // Units
  int queue_count[UNITS];
  int queue_tag[UNITS][2];
  int queue_left[UNITS][2];
  status_e queue_status[UNITS][2];
  bit queue_killed[UNITS][2];

  // Fair queueing model
  logic [VTIME_W-1:0] finish_m[TENANTS];
  logic [VTIME_W-1:0] vtime_m;
  int last_tenant_m;
  bit last_slot_m[TENANTS];
  longint bucket_level[TENANTS];
  longint busy_until[JOB_SLOTS];

  // Pick history
  longint hist_cycle[HISTORY];
  bit hist_valid[HISTORY];
  int hist_jslot[HISTORY];
  int hist_layer[HISTORY];
  int hist_frame[HISTORY];
  int hist_head = 0;
  longint last_dispatch_cycle = 0;

  // Previous-cycle inputs
  logic [JOB_SLOTS-1:0] slot_busy_prev;
  logic [TENANTS-1:0] abort_prev;
  logic [TENANTS-1:0] silent_prev;
  bit cpl_valid_prev = 1'b0;
  cpl_rec_t cpl_rec_prev;
  logic [TENANT_W-1:0] cpl_tenant_prev;
  bit cpl_ready_prev = 1'b0;
  bit free_expected = 1'b0;
  int free_expected_slot;
  bit desc_read_prev = 1'b0;
  int desc_read_slot;
  int desc_read_layer;

  // Measurements
  int dispatch_count = 0;
  int log_tenant[$];
  longint log_charge[$];
  int overrun_count = 0;
  int watch_tenant = -1;
  bit watch_tracking = 1'b0;
  bit [TENANTS-1:0] watch_served;
  int watch_arrivals = 0;
  int watch_debt = 0;
  int watch_max_others = 0;
  int watch_overtaken = 0;
  bit watch_was_cand = 1'b0;
  int next_tenant = -1;
  int next_others = 0;
  int next_first = -1;

  // Report order across the nine units
  bit [UNITS-1:0] last_reporters = '0;
  bit [UNITS-1:0] straggler_units = '0;
  int straggler_dispatches = 0;
  int kills_seen = 0;

  function automatic bit vtime_before(input logic [VTIME_W-1:0] a, input logic [VTIME_W-1:0] b);
    logic [VTIME_W-1:0] diff;
    diff = a - b;
    return diff[VTIME_W-1];
  endfunction

  function automatic int urange(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic int tenant_of(input int jslot);
    return jslot / SLOTS;
  endfunction

  function automatic bit has_work(input int t);
    return (job_valid[SLOTS*t] || job_valid[SLOTS*t+1]) && (cfg.weight[t] != 0) && !ctrl.abort[t];
  endfunction

  // Wavefront choice of a slot on the model board
  function automatic bit slot_choice(input int s, output int layer, output int frame);
    int best_key;
    bit found;
    found = 1'b0;
    best_key = 0;
    layer = 0;
    frame = 0;
    if (!job_valid[s] || job_stopped[s] || ctrl.abort[tenant_of(s)] || aborted_m[s]) return 1'b0;
    for (int l = 0; l < job_layers_of[s]; l++) begin
      bit ready;
      ready = !in_flight_m[s][l] && (frames_done_m[s][l] < job_frames_of[s]);
      if (l > 0) ready = ready && (frames_done_m[s][l-1] > frames_done_m[s][l]);
      if (ready && (!found || (l + frames_done_m[s][l] <= best_key))) begin
        found = 1'b1;
        best_key = l + frames_done_m[s][l];
        layer = l;
        frame = frames_done_m[s][l];
      end
    end
    return found;
  endfunction

  // F more than 2^46 but less than 2^47 below V
  function automatic bit lags_far(input logic [VTIME_W-1:0] finish);
    logic [VTIME_W-1:0] lag;
    lag = vtime_m - finish;
    return (lag > LAG_LIMIT) && (lag < HALF_RANGE);
  endfunction

  function automatic logic [VTIME_W-1:0] start_tag(input int t);
    return vtime_before(finish_m[t], vtime_m) ? vtime_m : finish_m[t];
  endfunction

  // Best step by the scheduling rule as of this cycle
  function automatic bit model_best(output int best_slot, output int best_layer,
                                    output int best_frame);
    bit found;
    int best_t;
    found = 1'b0;
    best_t = 0;
    best_slot = 0;
    best_layer = 0;
    best_frame = 0;
    for (int t = 0; t < TENANTS; t++) begin
      int l0, f0, l1, f1, use1, s, l, f;
      bit r0, r1, take;
      r0 = slot_choice(SLOTS * t, l0, f0);
      r1 = slot_choice(SLOTS * t + 1, l1, f1);
      if (!(r0 || r1) || !has_work(t) || !dmactl.bucket_ok[t]) continue;
      use1 = (r1 && !(r0 && last_slot_m[t])) ? 1 : 0;
      s = SLOTS * t + use1;
      l = use1 ? l1 : l0;
      f = use1 ? f1 : f0;
      take = !found;
      if (found) begin
        logic [VTIME_W-1:0] sa, sb;
        int oa, ob;
        sa = start_tag(t);
        sb = start_tag(best_t);
        oa = (t - last_tenant_m - 1) & (TENANTS - 1);
        ob = (best_t - last_tenant_m - 1) & (TENANTS - 1);
        if (sa != sb) take = vtime_before(sa, sb);
        else if (finish_m[t] != finish_m[best_t])
          take = vtime_before(finish_m[t], finish_m[best_t]);
        else take = oa < ob;
      end
      if (take) begin
        found = 1'b1;
        best_t = t;
        best_slot = s;
        best_layer = l;
        best_frame = f;
      end
    end
    return found;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s: %s", cycle, phase_name, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Descriptor table entry of a new job layer
  function automatic layer_entry_t random_entry();
    layer_entry_t e;
    e = '0;
    e.ltype = layer_type_e'($urandom % 4);
    e.gate_fmt = wfmt_e'($urandom % 2);
    e.proj_fmt = wfmt_e'($urandom % 2);
    e.fc_act = fc_act_e'($urandom % 4);
    e.in_width = DIM_W'(LANES * urange(1, 64));
    e.rec_width = DIM_W'(LANES * urange(0, 64));
    e.out_width = DIM_W'(LANES * urange(1, 64));
    e.cells = DIM_W'(LANES * urange(1, 64));
    e.proj = DIM_W'(LANES * urange(0, 32));
    e.gate_rows = ROW_W'(urange(1, 4096));
    e.k_x = K_W'($urandom);
    e.k_h = K_W'($urandom);
    e.k_p = K_W'($urandom);
    e.gate_wptr = {$urandom, $urandom} & ~40'h3F;
    e.gate_bptr = {$urandom, $urandom} & ~40'h3F;
    e.proj_wptr = {$urandom, $urandom} & ~40'h3F;
    e.proj_bptr = {$urandom, $urandom} & ~40'h3F;
    e.x_base = {$urandom, $urandom} & ~40'h3F;
    e.out_base = {$urandom, $urandom} & ~40'h3F;
    // Bases just below a 4 GB line make the frame offset carry into the upper bits
    if (chance(300)) e.x_base[31:20] = '1;
    if (chance(300)) e.out_base[31:20] = '1;
    e.h_base = {$urandom, $urandom} & ~40'h3F;
    e.c_base = {$urandom, $urandom} & ~40'h3F;
    for (int i = 0; i < 8; i++) e.gate_rq[i] = requant_t'($urandom);
    e.proj_rq = requant_t'($urandom);
    e.out_rq  = requant_t'($urandom);
    e.charge  = CHARGE_W'(urange(charge_min, charge_max));
    if (chance(big_charge_permille)) e.charge = CHARGE_W'(urange(65536, (1 << CHARGE_W) - 1));
    e.step_bytes = STEP_BYTES_W'(urange(1000, 20000));
    e.is_last = 1'b0;
    return e;
  endfunction

  // Model reset, as after rst_n
  task automatic model_reset();
    for (int s = 0; s < JOB_SLOTS; s++) begin
      job_valid[s]   = 1'b0;
      aborted_m[s]   = 1'b0;
      job_stopped[s] = 1'b0;
      fetch_free[s]  = 1'b1;
      busy_until[s]  = 0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        frames_done_m[s][l] = 0;
        in_flight_m[s][l]   = 1'b0;
      end
    end
    for (int k = 0; k < STEP_TAGS; k++) begin
      tag_busy_m[k] = 1'b0;
      tag_killed_m[k] = 1'b0;
      tag_failed_m[k] = 1'b0;
      tag_free_cycle[k] = 0;
      tag_kill_wait[k] = 0;
    end
    for (int u = 0; u < UNITS; u++) queue_count[u] = 0;
    for (int t = 0; t < TENANTS; t++) begin
      finish_m[t] = '0;
      last_slot_m[t] = 1'b1;
      next_job_cycle[t] = 0;
    end
    vtime_m = '0;
    last_tenant_m = TENANTS - 1;
    for (int i = 0; i < HISTORY; i++) hist_valid[i] = 1'b0;
    free_expected  = 1'b0;
    desc_read_prev = 1'b0;
    cpl_valid_prev = 1'b0;
    watch_tracking = 1'b0;
    watch_was_cand = 1'b0;
  endtask

  // Dispatch in this cycle: check against the model, then book it
  task automatic check_dispatch();
    step_cmd_t c;
    layer_entry_t e;
    int t, s, l, f;
    bit matched;
    logic [VTIME_W-1:0] start;
    logic [AXI_ADDR_W-1:0] x_expect, out_expect;
    int base, straggler;
    bit idle_engine;
    c = seen_cmd[0];
    for (int u = 1; u < UNITS; u++) begin
      if (!seen_cmd_valid[u] || (seen_cmd[u] != c)) fail("units saw different commands");
    end
    if (!(&unit_cmd_ready)) fail("dispatch while a unit had no room");
    t = int'(c.tenant);
    s = SLOTS * t + int'(c.slot);
    l = int'(c.layer);
    f = int'(c.frame);

    // Step is ready on the model board
    if (!job_valid[s]) fail($sformatf("dispatch to empty slot %0d", s));
    if (job_stopped[s]) fail($sformatf("dispatch of stopped job in slot %0d", s));
    if (ctrl.abort[t]) fail($sformatf("dispatch of aborted tenant %0d", t));
    if (aborted_m[s]) fail($sformatf("dispatch of aborted job in slot %0d", s));
    if (cfg.weight[t] == 0) fail($sformatf("dispatch of tenant %0d with weight 0", t));
    if (!dmactl.bucket_ok[t]) fail($sformatf("dispatch of tenant %0d with bucket low", t));
    if (l >= job_layers_of[s] || in_flight_m[s][l] || frames_done_m[s][l] != f
        || f >= job_frames_of[s] || (l > 0 && frames_done_m[s][l-1] <= f)) begin
      fail($sformatf(
           "step slot %0d layer %0d frame %0d not ready (done %0d, in flight %0d)",
           s,
           l,
           f,
           frames_done_m[s][l],
           in_flight_m[s][l]
           ));
    end

    // Pick rule, as seen at some cycle since the last dispatch
    matched = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      if (hist_valid[i] && hist_cycle[i] > last_dispatch_cycle
          && hist_cycle[i] >= cycle - PICK_WINDOW && hist_jslot[i] == s && hist_layer[i] == l
          && hist_frame[i] == f) begin
        matched = 1'b1;
      end
    end
    if (!matched)
      fail($sformatf("dispatch of slot %0d layer %0d frame %0d is not the pick", s, l, f));

    // Tag is free and the lowest free one
    if (tag_busy_m[c.tag]) fail($sformatf("tag %0d still busy", c.tag));
    for (int k = 0; k < int'(c.tag); k++) begin
      if (!tag_busy_m[k] && tag_free_cycle[k] < cycle - 8)
        fail($sformatf("tag %0d not lowest", c.tag));
    end

    // Command contents
    e = table_m[s][l];
    x_expect = e.x_base + AXI_ADDR_W'(64 * longint'(f) * longint'(e.in_width));
    out_expect = e.out_base + AXI_ADDR_W'(64 * longint'(f) * longint'(e.out_width));
    if (c.ltype != e.ltype || c.gate_fmt != e.gate_fmt || c.proj_fmt != e.proj_fmt
        || c.fc_act != e.fc_act || c.in_width != e.in_width || c.rec_width != e.rec_width
        || c.cells != e.cells || c.proj != e.proj || c.gate_rows != e.gate_rows
        || c.k_x != e.k_x || c.k_h != e.k_h || c.k_p != e.k_p || c.gate_wptr != e.gate_wptr
        || c.gate_bptr != e.gate_bptr || c.proj_wptr != e.proj_wptr
        || c.proj_bptr != e.proj_bptr || c.gate_rq != e.gate_rq || c.proj_rq != e.proj_rq
        || c.out_rq != e.out_rq || c.charge != e.charge) begin
      fail($sformatf("layer fields of slot %0d layer %0d differ from the table", s, l));
    end
    if (c.x_addr != x_expect) fail($sformatf("x_addr %h, expected %h", c.x_addr, x_expect));
    if (c.out_addr != out_expect)
      fail($sformatf("out_addr %h, expected %h", c.out_addr, out_expect));
    if (c.h_addr != e.h_base || c.c_addr != e.c_base) fail("h_addr or c_addr wrong");
    if (c.active_mask != job_active_of[s]) fail("active_mask wrong");
    if (c.zero_mask != ((f == 0) ? job_reset_of[s] : '0)) fail("zero_mask wrong");

    // Bucket take and charge in the same cycle
    if (!dmactl.take_valid || dmactl.take_tenant != c.tenant || dmactl.take_bytes != e.step_bytes)
      fail("bucket take missing or wrong");
    if (!cnt.charge_valid || cnt.charge_tenant != c.tenant || cnt.charge_cycles != e.charge)
      fail("charge missing or wrong");

    // Book the dispatch, with the rweight in force in this cycle
    start = start_tag(t);
    finish_m[t] = start + VTIME_W'(longint'(e.charge) * longint'(cfg.rweight[t]));
    if (u_dut.dispatch_start != start)
      fail($sformatf("start tag %h of tenant %0d, expected %h", u_dut.dispatch_start, t, start));
    if (u_dut.dispatch_finish != finish_m[t]) begin
      fail($sformatf(
           "finish tag %h of tenant %0d, expected %h (rweight %0d)",
           u_dut.dispatch_finish,
           t,
           finish_m[t],
           cfg.rweight[t]
           ));
    end
    if (next_tenant >= 0) begin
      if (next_first < 0) next_first = t;
      if (t == next_tenant) next_tenant = -1;
      else next_others++;
    end
    vtime_m = start;
    last_tenant_m = t;
    last_slot_m[t] = c.slot;
    in_flight_m[s][l] = 1'b1;
    tag_busy_m[c.tag] = 1'b1;
    tag_slot_m[c.tag] = s;
    tag_layer_m[c.tag] = l;
    tag_frame_m[c.tag] = f;
    tag_reported_m[c.tag] = '0;
    tag_failed_m[c.tag] = 1'b0;
    tag_killed_m[c.tag] = 1'b0;
    tag_kill_wait[c.tag] = 0;
    // Unit latencies of this step: a common part from the charge, a skew per unit, at
    // times one straggler, and at times an idle second engine, as with a single unit
    base = (int'(e.charge) / latency_div < latency_cap) ? int'(e.charge) / latency_div : latency_cap;
    straggler = chance(straggle_permille) ? urange(0, UNITS - 1) : -1;
    idle_engine = chance(idle_engine_permille);
    for (int k = 0; k < STEP_TAGS; k++) begin
      if (tag_busy_m[k] && $countones(tag_reported_m[k]) == UNITS - 1) begin
        straggler_dispatches++;
        straggler_units |= ~tag_reported_m[k];
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      int q;
      q = queue_count[u];
      if (q >= 2) fail("unit queue overflow");
      else begin
        queue_tag[u][q]  = int'(c.tag);
        queue_left[u][q] = base + urange(0, latency_jitter) + urange(0, unit_skew);
        if (idle_engine && u >= int'(U_MAC) + ENGINE_UNITS) queue_left[u][q] = urange(0, 2);
        if (u == straggler) queue_left[u][q] += urange(straggle_min, straggle_max);
        queue_status[u][q] = ST_OK;
        queue_killed[u][q] = 1'b0;
        if (chance(err_permille)) begin
          queue_status[u][q] = status_e'(urange(int'(ST_WINDOW), int'(ST_FORMAT)));
          queue_left[u][q]   = urange(0, queue_left[u][q]);
        end
        queue_count[u] = q + 1;
      end
    end
    dispatch_count++;
    last_dispatch_cycle = cycle;
    log_tenant.push_back(t);
    log_charge.push_back(longint'(e.charge));

    // Newcomer bound
    if (watch_tracking && t != watch_tenant) begin
      if (watch_served[t])
        fail($sformatf("tenant %0d served twice while tenant %0d waited", t, watch_tenant));
      watch_served[t] = 1'b1;
    end
    if (t == watch_tenant && watch_tracking) begin
      if ($countones(watch_served) > watch_max_others) watch_max_others = $countones(watch_served);
      if (watch_served != '0) watch_overtaken++;
      watch_tracking = 1'b0;
    end
  endtask

  // Done reports of this cycle
  task automatic take_reports();
    for (int k = 0; k < STEP_TAGS; k++) begin
      bit error_now;
      status_e status;
      error_now = 1'b0;
      status = ST_OK;
      for (int u = UNITS - 1; u >= 0; u--) begin
        if (unit_done_valid[u] && unit_done_tag[u] == TAG_W'(k)) begin
          if (!tag_busy_m[k]) fail($sformatf("report for idle tag %0d", k));
          if (tag_reported_m[k][u]) fail($sformatf("second report of tag %0d by unit %0d", k, u));
          tag_reported_m[k][u] = 1'b1;
          if (unit_done_status[u] != ST_OK) begin
            error_now = 1'b1;
            status = unit_done_status[u];
          end
        end
      end
      if (error_now && !tag_failed_m[k]) begin
        int s;
        s = tag_slot_m[k];
        tag_failed_m[k] = 1'b1;
        if (!job_stopped[s]) begin
          job_stopped[s] = 1'b1;
          job_err_status[s] = status;
          job_err_field[s] = FLD_NONE;
          job_err_layer[s] = tag_layer_m[k];
          job_err_frame[s] = tag_frame_m[k];
        end
      end
      if (tag_busy_m[k] && (&tag_reported_m[k])) begin
        int s;
        s = tag_slot_m[k];
        for (int u = 0; u < UNITS; u++) begin
          if (unit_done_valid[u] && unit_done_tag[u] == TAG_W'(k)) last_reporters[u] = 1'b1;
        end
        tag_busy_m[k] = 1'b0;
        tag_free_cycle[k] = cycle;
        in_flight_m[s][tag_layer_m[k]] = 1'b0;
        if (!tag_failed_m[k]) frames_done_m[s][tag_layer_m[k]]++;
        if (busy_until[s] < cycle + busy_tail) busy_until[s] = cycle + urange(0, busy_tail);
      end
    end
  endtask

  // Kill pulses and the kill deadline
  task automatic take_kills();
    if (seen_kill_valid[0]) begin
      int k;
      k = int'(seen_kill_tag[0]);
      kills_seen++;
      for (int u = 1; u < UNITS; u++) begin
        if (!seen_kill_valid[u] || seen_kill_tag[u] != seen_kill_tag[0])
          fail("kill not sent to all units");
      end
      if (!tag_busy_m[k] && tag_free_cycle[k] < cycle - 2)
        fail($sformatf("kill of idle tag %0d", k));
      else if (tag_busy_m[k]) begin
        int s;
        s = tag_slot_m[k];
        if (tag_killed_m[k]) fail($sformatf("tag %0d killed twice", k));
        if (!tag_failed_m[k] && !job_stopped[s] && !aborted_m[s] && !abort_prev[tenant_of(
                s
            )] && !ctrl.abort[tenant_of(
                s
            )])
          fail($sformatf("kill of healthy tag %0d", k));
        tag_killed_m[k] = 1'b1;
        for (int u = 0; u < UNITS; u++) begin
          for (int q = 0; q < queue_count[u]; q++) begin
            if (queue_tag[u][q] == k) begin
              queue_killed[u][q] = 1'b1;
              queue_left[u][q]   = urange(0, 2);
            end
          end
        end
      end
    end else begin
      for (int u = 1; u < UNITS; u++) if (seen_kill_valid[u]) fail("kill not sent to all units");
    end
    for (int k = 0; k < STEP_TAGS; k++) begin
      int s;
      s = tag_slot_m[k];
      if (tag_busy_m[k] && !tag_killed_m[k] && !(&tag_reported_m[k])
          && (tag_failed_m[k] || job_stopped[s] || aborted_m[s] || ctrl.abort[tenant_of(
              s
          )])) begin
        tag_kill_wait[k]++;
        if (tag_kill_wait[k] > KILL_LIMIT) begin
          fail($sformatf("tag %0d of a failed or aborted job not killed", k));
          tag_kill_wait[k] = 0;
        end
      end else begin
        tag_kill_wait[k] = 0;
      end
    end
  endtask

  // Slot of a tenant's job by its id
  function automatic int slot_of_job(input int t, input int unsigned id);
    for (int i = 0; i < SLOTS; i++) begin
      if (job_valid[SLOTS*t+i] && job_id_of[SLOTS*t+i] == id) return SLOTS * t + i;
    end
    return -1;
  endfunction

  function automatic string busy_reason(input int s);
    string reason;
    reason = slot_busy_prev[s] ? "slot busy" : "";
    for (int k = 0; k < STEP_TAGS; k++) begin
      if (tag_busy_m[k] && tag_slot_m[k] == s) begin
        reason = {
          reason,
          $sformatf(" tag %0d reported %b killed %0d", k, tag_reported_m[k], tag_killed_m[k])
        };
      end
    end
    return reason;
  endfunction

  function automatic bit job_quiet(input int s);
    for (int k = 0; k < STEP_TAGS; k++) if (tag_busy_m[k] && tag_slot_m[k] == s) return 1'b0;
    return !slot_busy_prev[s];
  endfunction

  // Completion records and freed slots
  task automatic take_completions();
    if (free_expected) begin
      if (!job.free_valid || int'(job_slot(job.free_tenant, job.free_slot)) != free_expected_slot)
        fail("slot not freed after its completion");
    end else if (job.free_valid) begin
      int s, t;
      s = int'(job_slot(job.free_tenant, job.free_slot));
      t = tenant_of(s);
      if (!job_valid[s]) fail($sformatf("free of empty slot %0d", s));
      else if (!((abort_prev[t] || aborted_m[s]) && silent_prev[t]))
        fail($sformatf("slot %0d freed without a record", s));
      else if (!job_quiet(s)) fail($sformatf("silent end of slot %0d with work outstanding", s));
      job_valid[s] = 1'b0;
      jobs_ended++;
      jobs_silent++;
    end
    if (job.free_valid) begin
      fetch_free[int'(job_slot(job.free_tenant, job.free_slot))] = 1'b1;
    end
    free_expected = 1'b0;

    if (cpl.valid && cpl_valid_prev && !cpl_ready_prev) begin
      if (cpl.rec != cpl_rec_prev || cpl.tenant != cpl_tenant_prev)
        fail("record changed while waiting");
    end
    if (cpl.valid && !(cpl_valid_prev && !cpl_ready_prev)) begin
      int t, s;
      cpl_rec_t expect_rec;
      t = int'(cpl.tenant);
      s = slot_of_job(t, cpl.rec.job_id);
      if (s < 0) fail($sformatf("record for unknown job %0d of tenant %0d", cpl.rec.job_id, t));
      else begin
        if (!job_quiet(s))
          fail($sformatf("record of slot %0d with work outstanding (%s)", s, busy_reason(s)));
        expect_rec = '0;
        expect_rec.job_id = job_id_of[s];
        if (abort_prev[t] || aborted_m[s]) begin
          if (!abort_prev[t]) late_aborts++;
          expect_rec.status = ST_ABORTED;
          expect_rec.field  = FLD_NONE;
        end else if (job_stopped[s]) begin
          expect_rec.status = job_err_status[s];
          expect_rec.field  = job_err_field[s];
          expect_rec.layer  = 8'(job_err_layer[s]);
          expect_rec.frame  = 8'(job_err_frame[s]);
        end else begin
          expect_rec.status = ST_OK;
          expect_rec.field  = FLD_NONE;
          if (frames_done_m[s][job_layers_of[s]-1] != job_frames_of[s])
            fail($sformatf("job of slot %0d completed before its last frame", s));
        end
        if (cpl.rec != expect_rec) begin
          fail($sformatf("record %h, expected %h", cpl.rec, expect_rec));
        end
      end
    end
    if (cpl.valid && cpl.ready) begin
      int s;
      s = slot_of_job(int'(cpl.tenant), cpl.rec.job_id);
      if (s >= 0) begin
        job_valid[s] = 1'b0;
        free_expected = 1'b1;
        free_expected_slot = s;
        jobs_ended++;
        if (cpl.rec.status == ST_ABORTED) jobs_aborted++;
        else if (cpl.rec.status != ST_OK) jobs_failed++;
      end
    end
    cpl_valid_prev = cpl.valid;
    cpl_ready_prev = cpl.ready;
    cpl_rec_prev = cpl.rec;
    cpl_tenant_prev = cpl.tenant;
  endtask

  // Job handed over in this cycle
  task automatic take_start();
    if (job.start_valid && job.start_ready) begin
      int s;
      s = int'(job_slot(job.start_tenant, job.start_slot));
      if (job_valid[s]) fail($sformatf("start into busy slot %0d", s));
      job_valid[s] = 1'b1;
      aborted_m[s] = 1'b0;
      job_id_of[s] = job.start_info.job_id;
      job_frames_of[s] = int'(job.start_info.frames);
      job_layers_of[s] = int'(job.start_info.layers);
      job_active_of[s] = job.start_info.active_mask;
      job_reset_of[s] = job.start_info.reset_mask;
      job_stopped[s] = job.start_status != ST_OK;
      job_err_status[s] = job.start_status;
      job_err_field[s] = job.start_field;
      job_err_layer[s] = int'(job.start_layer);
      job_err_frame[s] = 0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        frames_done_m[s][l] = 0;
        in_flight_m[s][l]   = 1'b0;
      end
      fetch_free[s] = 1'b0;
      busy_until[s] = cycle + urange(0, busy_tail);
      jobs_started++;
      job.start_valid <= 1'b0;
    end
  endtask

  // Fetcher: offer a job when a tenant has a free slot
  task automatic drive_fetch();
    if (job.start_valid && !job.start_ready) return;
    if (job.start_valid && job.start_ready) return;
    if (!phase_run) return;
    for (int i = 0; i < TENANTS; i++) begin
      int t;
      t = int'((cycle + i) % TENANTS);
      if (tenant_jobs[t] == 0 || ctrl.abort[t] || next_job_cycle[t] > cycle) continue;
      for (int j = 0; j < SLOTS; j++) begin
        int s;
        s = SLOTS * t + j;
        if (fetch_free[s] && !job_valid[s]) begin
          job_info_t info;
          int layers;
          layers = urange(tenant_layers_min[t], tenant_layers_max[t]);
          info = '0;
          info.job_id = next_job_id;
          info.stream_group = GROUP_ID_W'($urandom);
          info.frames = FRAME_CNT_W'(urange(tenant_frames_min[t], tenant_frames_max[t]));
          info.layers = LAYER_CNT_W'(layers);
          info.active_mask = STREAMS'({$urandom, $urandom});
          info.reset_mask = STREAMS'({$urandom, $urandom});
          for (int l = 0; l < MAX_LAYERS; l++) table_m[s][l] = random_entry();
          job.start_valid  <= 1'b1;
          job.start_tenant <= TENANT_W'(t);
          job.start_slot   <= SLOT_W'(j);
          job.start_info   <= info;
          if (chance(bad_permille)) begin
            job.start_status <= status_e'(urange(int'(ST_DESC), int'(ST_BUS)));
            job.start_field  <= field_e'(urange(1, 8));
            job.start_layer  <= LAYER_W'(urange(0, MAX_LAYERS - 1));
          end else begin
            job.start_status <= ST_OK;
            job.start_field  <= FLD_NONE;
            job.start_layer  <= '0;
          end
          next_job_id++;
          if (tenant_jobs[t] > 0) tenant_jobs[t]--;
          next_job_cycle[t] = cycle + urange(tenant_gap_min[t], tenant_gap_max[t]);
          return;
        end
      end
    end
  endtask

  // Units: report the head of each queue when its time is up
  task automatic drive_units();
    for (int u = 0; u < UNITS; u++) begin
      bit report;
      report = 1'b0;
      if (queue_count[u] > 0) begin
        if (queue_left[u][0] <= 0) begin
          report = 1'b1;
          unit_done_tag[u] <= TAG_W'(queue_tag[u][0]);
          unit_done_status[u] <= queue_killed[u][0] && queue_status[u][0] == ST_OK ? ST_ABORTED
              : queue_status[u][0];
          queue_tag[u][0] = queue_tag[u][1];
          queue_left[u][0] = queue_left[u][1];
          queue_status[u][0] = queue_status[u][1];
          queue_killed[u][0] = queue_killed[u][1];
          queue_count[u]--;
        end else begin
          queue_left[u][0]--;
        end
      end
      unit_done_valid[u] <= report;
      if (!report) begin
        unit_done_tag[u] <= TAG_W'($urandom);
        unit_done_status[u] <= ST_OK;
      end
      unit_cmd_ready[u] <= (queue_count[u] < 2) && !units_hold;
    end
  endtask

  // Descriptor table, buckets, slot traffic and the completion writer
  task automatic drive_environment();
    if (desc.rd_valid && desc.rd_ready) begin
      desc.rd_data_valid <= 1'b1;
      desc.rd_data <= table_m[desc.rd_slot][desc.rd_layer];
    end else begin
      desc.rd_data_valid <= 1'b0;
      desc.rd_data <= random_entry();
    end
    desc.rd_ready <= chance(desc_ready_permille);

    for (int t = 0; t < TENANTS; t++) begin
      if (dmactl.take_valid && dmactl.take_tenant == TENANT_W'(t) && tenant_limited[t]) begin
        bucket_level[t] -= 256 * longint'(dmactl.take_bytes);
      end
      if (tenant_limited[t]) begin
        bucket_level[t] += bucket_rate[t];
        if (bucket_level[t] > 256 * bucket_depth[t]) bucket_level[t] = 256 * bucket_depth[t];
      end else begin
        bucket_level[t] = 256 * bucket_depth[t];
      end
      dmactl.bucket_ok[t] <= (bucket_level[t] >= 0) && !tenant_held[t];
    end

    for (int s = 0; s < JOB_SLOTS; s++) begin
      bit busy;
      busy = busy_until[s] > cycle;
      for (int k = 0; k < STEP_TAGS; k++) if (tag_busy_m[k] && tag_slot_m[k] == s) busy = 1'b1;
      dmactl.slot_busy[s] <= busy;
    end
    cpl.ready <= chance(cpl_ready_permille);
  endtask

  // Fair-queueing bookkeeping that the spec applies every cycle
  task automatic idle_adjust();
    for (int t = 0; t < TENANTS; t++) begin
      bit dispatching;
      dispatching = seen_cmd_valid[0] && int'(seen_cmd[0].tenant) == t;
      if (dispatching) continue;
      if (ctrl.clear[t]) finish_m[t] = vtime_m;
      else if (!has_work(t) && vtime_before(finish_m[t], vtime_m)) finish_m[t] = vtime_m;
      else if (has_work(t) && lags_far(finish_m[t])) finish_m[t] = vtime_m - LAG_LIMIT;
    end
  endtask

  // Tags of the design against the model, as both stand after the last edge
  task automatic check_tags();
    if (u_dut.virtual_time != vtime_m)
      fail($sformatf("virtual time %h, expected %h", u_dut.virtual_time, vtime_m));
    for (int t = 0; t < TENANTS; t++) begin
      if (u_dut.finish_tag[t] != finish_m[t]) begin
        fail($sformatf(
             "finish tag of tenant %0d is %h, expected %h", t, u_dut.finish_tag[t], finish_m[t]));
      end
    end
  endtask

  // Newcomer tracking by the model
  task automatic watch_newcomer();
    int ll, lf;
    bit cand;
    if (watch_tenant < 0) return;
    cand = has_work(watch_tenant) && dmactl.bucket_ok[watch_tenant] && (
        slot_choice(SLOTS * watch_tenant, ll, lf) || slot_choice(SLOTS * watch_tenant + 1, ll, lf));
    if (!cand) begin
      watch_tracking = 1'b0;
    end else if (!watch_was_cand) begin
      if (!vtime_before(vtime_m, finish_m[watch_tenant])) begin
        watch_tracking = 1'b1;
        watch_served = '0;
        watch_arrivals++;
      end else begin
        watch_debt++;
      end
    end
    watch_was_cand = cand;
  endtask

  // Main loop: the model follows every clock edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      job.start_valid <= 1'b0;
      unit_done_valid <= '0;
      unit_cmd_ready <= '0;
      desc.rd_data_valid <= 1'b0;
      desc.rd_ready <= 1'b0;
      dmactl.bucket_ok <= '1;
      dmactl.slot_busy <= '0;
      cpl.ready <= 1'b0;
    end else begin
      int bs, bl, bf;
      bit found;

      valid_at_edge = job_valid;
      check_tags();

      // Best step as of this cycle
      found = model_best(bs, bl, bf);
      hist_head = (hist_head + 1) % HISTORY;
      hist_cycle[hist_head] = cycle;
      hist_valid[hist_head] = found;
      hist_jslot[hist_head] = bs;
      hist_layer[hist_head] = bl;
      hist_frame[hist_head] = bf;

      watch_newcomer();
      idle_adjust();
      if (seen_cmd_valid[0]) check_dispatch();
      else begin
        for (int u = 1; u < UNITS; u++) if (seen_cmd_valid[u]) fail("cmd_valid not to all units");
        if (dmactl.take_valid || cnt.charge_valid) fail("take or charge without dispatch");
      end
      if (ctrl.wait_overrun) begin
        overrun_count++;
        if (overrun_count <= 3) $display("wait overrun in phase %s at cycle %0d", phase_name, cycle);
      end
      take_reports();
      take_kills();
      take_completions();
      take_start();

      drive_units();
      drive_fetch();
      drive_environment();
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (valid_at_edge[s] && ctrl.abort[tenant_of(s)]) aborted_m[s] = 1'b1;
      end
    end
    slot_busy_prev <= dmactl.slot_busy;
    abort_prev <= ctrl.abort;
    silent_prev <= ctrl.silent;
  end

  // WEIGHT register of a tenant, with its rweight as software writes it
  task automatic set_weight(input int t, input int weight);
    int reciprocal;
    reciprocal = (weight == 0) ? 0 : (65536 + weight / 2) / weight;
    if (reciprocal > 65535) reciprocal = 65535;
    cfg.weight[t]  <= WEIGHT_W'(weight);
    cfg.rweight[t] <= RWEIGHT_W'(reciprocal);
  endtask

  // Settings of a phase
  task automatic set_tenant(input int t, input int weight, input int jobs, input int layers_min,
                            input int layers_max, input int frames_min, input int frames_max,
                            input int gap_min, input int gap_max);
    set_weight(t, weight);
    tenant_jobs[t] = jobs;
    tenant_layers_min[t] = layers_min;
    tenant_layers_max[t] = layers_max;
    tenant_frames_min[t] = frames_min;
    tenant_frames_max[t] = frames_max;
    tenant_gap_min[t] = gap_min;
    tenant_gap_max[t] = gap_max;
    tenant_limited[t] = 1'b0;
    tenant_held[t] = 1'b0;
  endtask

  function automatic bit units_empty();
    for (int u = 0; u < UNITS; u++) if (queue_count[u] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic clear_tenants();
    for (int t = 0; t < TENANTS; t++) set_tenant(t, 0, 0, 1, 1, 1, 1, 0, 0);
  endtask

  // Stop new jobs and wait until every job has ended
  task automatic drain(input int limit);
    int waited;
    for (int t = 0; t < TENANTS; t++) tenant_jobs[t] = 0;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      @(posedge clk);
      busy = job.start_valid;
      for (int s = 0; s < JOB_SLOTS; s++) busy = busy || job_valid[s];
      if (!busy && !cpl.valid) break;
      waited++;
    end
    if (waited >= limit) fail("jobs did not end");
    repeat (20) @(posedge clk);
  endtask

  task automatic block_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Shares of the given tenants over windows of dispatched array cycles
  task automatic check_shares(input string label, input int first, input int warmup,
                              input bit [TENANTS-1:0] set, input bit [TENANTS-1:0] checked,
                              input int weights[TENANTS], input bit floor_only);
    int  total_weight;
    real worst;
    int  windows;
    total_weight = 0;
    for (int t = 0; t < TENANTS; t++) if (set[t]) total_weight += weights[t];
    worst   = 0.0;
    windows = 0;
    for (int start = first + warmup; start < log_tenant.size(); start += 8) begin
      longint served[TENANTS];
      longint sum;
      int i;
      for (int t = 0; t < TENANTS; t++) served[t] = 0;
      sum = 0;
      i   = start;
      while (i < log_tenant.size() && sum < FAIR_WINDOW) begin
        if (set[log_tenant[i]]) begin
          served[log_tenant[i]] += log_charge[i];
          sum += log_charge[i];
        end
        i++;
      end
      if (sum < FAIR_WINDOW) break;
      windows++;
      for (int t = 0; t < TENANTS; t++) begin
        real share, target, dev;
        if (!checked[t]) continue;
        share = real'(served[t]) / real'(sum);
        target = real'(weights[t]) / real'(total_weight);
        dev = floor_only ? target - share : ((share > target) ? share - target : target - share);
        if (dev > worst) worst = dev;
      end
    end
    $display("%s: %0d windows of %0d array cycles, worst share deviation %0.2f points", label,
             windows, FAIR_WINDOW, 100.0 * worst);
    if (windows < 5) fail($sformatf("%s: only %0d windows measured", label, windows));
    if (worst > 0.03) fail($sformatf("%s: share off by %0.2f points", label, 100.0 * worst));
  endtask

  initial begin
    int weights[TENANTS];
    int first;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    cfg.enable = '0;
    cfg.window = '0;
    cfg.bucket = '0;
    cfg.quantum = QUANTUM_W'('1);
    ctrl.abort = '0;
    ctrl.silent = '0;
    ctrl.clear = '0;
    dmactl.tenant_busy = '0;
    dmactl.quiet = 1'b0;
    for (int t = 0; t < TENANTS; t++) begin
      bucket_depth[t] = 100000;
      bucket_rate[t]  = 0;
      bucket_level[t] = 0;
    end
    clear_tenants();
    block_reset(5);

    // Random traffic with errors, bad descriptors, aborts and a reset in the middle
    phase_name = "random";
    err_permille = 8;
    bad_permille = 60;
    charge_min = 100;
    charge_max = 3000;
    big_charge_permille = 100;
    unit_skew = 30;
    idle_engine_permille = 150;
    for (int t = 0; t < TENANTS; t++) set_tenant(t, urange(1, 255), 12, 1, 4, 1, 6, 0, 40);
    phase_run = 1'b1;
    for (int round = 0; round < 6; round++) begin
      int victim;
      repeat (urange(
          800, 2000
      )) begin
        @(posedge clk);
        if (chance(20)) begin
          int t;
          t = urange(0, TENANTS - 1);
          if (!(job_valid[SLOTS*t] || job_valid[SLOTS*t+1])) begin
            ctrl.clear[t] <= 1'b1;
          end
        end else begin
          ctrl.clear <= '0;
        end
      end
      ctrl.clear <= '0;
      victim = urange(0, TENANTS - 1);
      ctrl.silent[victim] <= round[0];
      ctrl.abort[victim]  <= 1'b1;
      begin
        int waited;
        waited = 0;
        @(posedge clk);
        while (!ctrl.jobs_idle[victim] && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 20000) fail($sformatf("aborted tenant %0d did not empty", victim));
      end
      repeat (urange(0, 50)) @(posedge clk);
      ctrl.abort[victim]  <= 1'b0;
      ctrl.silent[victim] <= 1'b0;
      if (round == 2) begin
        phase_name = "reset";
        block_reset(urange(1, 6));
        phase_name = "random";
        for (int t = 0; t < TENANTS; t++) set_tenant(t, urange(1, 255), 10, 1, 4, 1, 6, 0, 40);
      end
    end
    drain(PHASE_LIMIT);
    $display("random: %0d jobs started, %0d ended (%0d failed, %0d aborted, %0d silent), %0d steps",
             jobs_started, jobs_ended, jobs_failed, jobs_aborted, jobs_silent, dispatch_count);
    if (jobs_failed == 0 || jobs_aborted == 0 || jobs_silent == 0)
      fail("random phase missed a case");
    $display("random: %0d kills, last report of a step came from units %b", kills_seen,
             last_reporters);
    if (kills_seen == 0) fail("random phase sent no kill");
    if (last_reporters != '1) fail("not every unit was the last to report a step");

    // One unit of every step reports long after the other eight, so the scheduler
    // must hold the tag and the board until that ninth report
    phase_name = "straggler";
    err_permille = 2;
    bad_permille = 0;
    big_charge_permille = 0;
    unit_skew = 10;
    idle_engine_permille = 0;
    straggle_permille = 1000;
    straggler_dispatches = 0;
    straggler_units = '0;
    clear_tenants();
    for (int t = 0; t < 4; t++) set_tenant(t, 4, MAX_TENANT_JOBS, 1, 3, 4, 12, 0, 20);
    repeat (30000) @(posedge clk);
    drain(PHASE_LIMIT);
    $display("straggler: %0d dispatches while a step waited for its ninth report, stragglers %b",
             straggler_dispatches, straggler_units);
    if (straggler_dispatches < 20)
      fail($sformatf("only %0d dispatches behind a straggler", straggler_dispatches));
    if (straggler_units != '1) fail("not every unit was a straggler at a dispatch");
    straggle_permille = 0;
    unit_skew = 0;

    // Short aborts of backlogged tenants: nothing of theirs may go out meanwhile
    phase_name = "abort";
    err_permille = 0;
    bad_permille = 0;
    big_charge_permille = 0;
    clear_tenants();
    for (int t = 0; t < 4; t++) set_tenant(t, 4, MAX_TENANT_JOBS, 1, 3, 4, 12, 0, 20);
    repeat (300) begin
      int victim;
      repeat (urange(10, 60)) @(posedge clk);
      victim = urange(0, 3);
      ctrl.abort[victim] <= 1'b1;
      repeat (urange(1, 8)) @(posedge clk);
      ctrl.abort[victim] <= 1'b0;
    end
    drain(PHASE_LIMIT);
    $display("abort: %0d jobs ended, %0d aborted, %0d of them after ABORT was cleared", jobs_ended,
             jobs_aborted, late_aborts);
    if (late_aborts == 0) fail("no job ended aborted after a short abort");

    // Four backlogged tenants 8:4:2:2
    phase_name   = "fair";
    err_permille = 0;
    bad_permille = 0;
    charge_min   = 500;
    charge_max   = 1500;
    clear_tenants();
    weights = '{default: 0};
    weights[0] = 8;
    weights[1] = 4;
    weights[2] = 2;
    weights[3] = 2;
    for (int t = 0; t < 4; t++) set_tenant(t, weights[t], MAX_TENANT_JOBS, 2, 3, 8, 16, 0, 0);
    first = log_tenant.size();
    repeat (30000) @(posedge clk);
    check_shares("fair 8:4:2:2", first, 40, 16'h000F, 16'h000F, weights, 1'b0);

    // A rate-limited fifth tenant leaves the ratio of the others alone. Tenant 4 may
    // still owe service from the random phase, so a tenant reset first sets its F to V
    // and the phase does not depend on how far V has come since.
    phase_name = "rate";
    ctrl.clear[4] <= 1'b1;
    @(posedge clk);
    ctrl.clear[4] <= 1'b0;
    set_tenant(4, 8, MAX_TENANT_JOBS, 1, 2, 8, 16, 0, 0);
    tenant_limited[4] = 1'b1;
    bucket_rate[4] = 256 * 8;
    bucket_depth[4] = 20000;
    bucket_level[4] = 0;
    first = log_tenant.size();
    repeat (30000) @(posedge clk);
    check_shares("rate-limited neighbour", first, 40, 16'h000F, 16'h000F, weights, 1'b0);
    begin
      int limited_steps;
      limited_steps = 0;
      for (int i = first; i < log_tenant.size(); i++) if (log_tenant[i] == 4) limited_steps++;
      $display("rate: limited tenant got %0d of %0d steps", limited_steps,
               log_tenant.size() - first);
      if (limited_steps == 0) fail("rate-limited tenant never ran");
    end
    drain(PHASE_LIMIT);

    // Newcomer against four backlogged tenants
    phase_name = "newcomer";
    clear_tenants();
    for (int t = 0; t < 4; t++) set_tenant(t, weights[t], MAX_TENANT_JOBS, 2, 3, 8, 16, 0, 0);
    set_tenant(5, 4, 60, 1, 1, 1, 2, 150, 600);
    watch_tenant = 5;
    watch_arrivals = 0;
    watch_debt = 0;
    repeat (40000) @(posedge clk);
    $display(
        "newcomer: %0d arrivals without debt checked, %0d with debt, at most %0d others served",
        watch_arrivals, watch_debt, watch_max_others);
    if (watch_arrivals < 10) fail("too few newcomer arrivals checked");
    watch_tenant = -1;
    drain(PHASE_LIMIT);

    // Three tenants with short jobs rejoin against a backlogged one
    phase_name = "rejoin";
    clear_tenants();
    for (int t = 0; t < 4; t++) weights[t] = 4;
    set_tenant(0, 4, MAX_TENANT_JOBS, 2, 3, 8, 16, 0, 0);
    for (int t = 1; t < 4; t++) set_tenant(t, 4, MAX_TENANT_JOBS, 1, 1, 1, 1, 0, 30);
    first = log_tenant.size();
    repeat (30000) @(posedge clk);
    begin
      int only_backlogged[TENANTS];
      only_backlogged = '{default: 0};
      only_backlogged[0] = 4;
      for (int t = 1; t < 4; t++) only_backlogged[t] = 4;
      check_shares("backlogged tenant against rejoiners", first, 40, 16'h000F, 16'h0001,
                   only_backlogged, 1'b1);
    end
    drain(PHASE_LIMIT);

    // Two tenants held back while a third runs fall below V with different finish
    // tags. Released together they tie on the start tag, and the smaller F goes first.
    phase_name = "tie";
    clear_tenants();
    set_tenant(0, 2, MAX_TENANT_JOBS, 1, 2, 4, 8, 0, 0);
    set_tenant(1, 8, MAX_TENANT_JOBS, 1, 2, 4, 8, 0, 0);
    set_tenant(2, 4, MAX_TENANT_JOBS, 1, 2, 4, 8, 0, 0);
    first = log_tenant.size();
    for (int round = 0; round < 12; round++) begin
      repeat (urange(200, 600)) @(posedge clk);
      tenant_held[0] = 1'b1;
      tenant_held[1] = 1'b1;
      repeat (urange(300, 900)) @(posedge clk);
      tenant_held[0] = 1'b0;
      tenant_held[1] = 1'b0;
    end
    begin
      int firsts[TENANTS];
      firsts = '{default: 0};
      for (int i = first + 1; i < log_tenant.size(); i++) begin
        if (log_tenant[i-1] == 2 && log_tenant[i] != 2) firsts[log_tenant[i]]++;
      end
      $display("tie: after tenant 2 ran alone, tenant 0 went first %0d times, tenant 1 %0d times",
               firsts[0], firsts[1]);
    end
    drain(PHASE_LIMIT);

    // WEIGHT writes while a step is staged and the units hold cmd_ready low. A changed
    // weight must set the finish tag of that step at dispatch, a weight of 0 or a halt
    // must keep it from going out.
    phase_name = "weight";
    clear_tenants();
    set_tenant(0, 4, MAX_TENANT_JOBS, 1, 3, 32, 64, 0, 0);
    set_tenant(1, 2, MAX_TENANT_JOBS, 1, 3, 32, 64, 0, 0);
    set_tenant(2, 8, MAX_TENANT_JOBS, 1, 3, 32, 64, 0, 0);
    repeat (1000) @(posedge clk);
    begin
      int changed, moved, zeroed, halted, late;
      int choices[5] = '{1, 3, 16, 64, 255};
      changed = 0;
      moved = 0;
      zeroed = 0;
      halted = 0;
      late = 0;
      for (int round = 0; round < 36; round++) begin
        int t, waited, old_weight, new_weight;
        repeat (urange(20, 300)) @(posedge clk);
        units_hold = 1'b1;
        waited = 0;
        while (!units_empty() && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        repeat (60) @(posedge clk);
        if (!u_dut.u_step.staged_valid) begin
          fail("no step staged while the units were held");
          units_hold = 1'b0;
          continue;
        end
        t = int'(u_dut.u_step.staged_id.tenant);
        old_weight = int'(cfg.weight[t]);
        case (round % 3)
          0: begin
            new_weight = choices[urange(0, 4)];
            if (new_weight == old_weight) new_weight = (old_weight == 1) ? 255 : 1;
            set_weight(t, new_weight);
            repeat (urange(20, 40)) @(posedge clk);
            // A job that ended meanwhile can move the pick to another tenant
            if (!u_dut.u_step.staged_valid || int'(u_dut.u_step.staged_id.tenant) != t) begin
              moved++;
              units_hold = 1'b0;
            end else begin
              next_tenant = t;
              next_others = 0;
              next_first = -1;
              units_hold = 1'b0;
              waited = 0;
              while (next_tenant >= 0 && waited < 2000) begin
                @(posedge clk);
                waited++;
              end
              if (next_tenant >= 0) fail($sformatf("staged tenant %0d not dispatched", t));
              else if (next_first != t)
                fail($sformatf("tenant %0d went before the staged tenant %0d", next_first, t));
              next_tenant = -1;
              changed++;
            end
          end
          1: begin
            set_weight(t, 0);
            repeat (urange(1, 30)) @(posedge clk);
            units_hold = 1'b0;
            repeat (300) @(posedge clk);
            set_weight(t, old_weight);
            zeroed++;
          end
          default: begin
            ctrl.abort[t] <= 1'b1;
            repeat (urange(1, 8)) @(posedge clk);
            ctrl.abort[t] <= 1'b0;
            units_hold = 1'b0;
            halted++;
          end
        endcase
      end

      // Weight writes at random times, also while a command is being built
      repeat (400) begin
        repeat (urange(1, 120)) @(posedge clk);
        set_weight(urange(0, 2), choices[urange(0, 4)]);
        late++;
      end
      $display(
          "weight: %0d staged steps dispatched with a new weight, %0d picks moved, %0d held at weight 0, %0d halted, %0d writes in traffic",
          changed, moved, zeroed, halted, late);
      if (changed < 8) fail($sformatf("only %0d reweighted staged steps checked", changed));
    end
    drain(PHASE_LIMIT);

    // One tenant keeps its job but its bucket stays negative while the other runs the
    // largest steps, so V runs 2^47 ahead of the held tenant's finish tag. Released,
    // its start tag is V and it goes after at most the step already picked. Two
    // rounds take V once round 2^48.
    phase_name = "wrap";
    clear_tenants();
    charge_min = (1 << CHARGE_W) - 1;
    charge_max = (1 << CHARGE_W) - 1;
    set_tenant(0, 1, MAX_TENANT_JOBS, 1, 1, 32, 64, 0, 0);
    set_tenant(1, 1, MAX_TENANT_JOBS, 1, 1, 32, 64, 0, 0);
    for (int round = 0; round < 2; round++) begin
      longint unsigned advance;
      logic [VTIME_W-1:0] vtime_prev;
      logic [VTIME_W-1:0] vtime_step;
      int waited;
      tenant_held[1] = 1'b1;
      waited = 0;
      while (!(job_valid[SLOTS] || job_valid[SLOTS+1]) && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      advance = 0;
      vtime_prev = vtime_m;
      waited = 0;
      while (advance < (longint'(1) << 47) + (longint'(1) << 45) && waited < 200_000) begin
        @(posedge clk);
        vtime_step = vtime_m - vtime_prev;
        advance += longint'(vtime_step);
        vtime_prev = vtime_m;
        waited++;
      end
      if (waited >= 200_000) fail("virtual time did not advance by 2^47");
      if (!has_work(1)) fail("held tenant lost its work");
      $display("wrap: V advanced by %0d x 2^40 while tenant 1 was held, its F lags V by %h",
               advance >> 40, vtime_m - finish_m[1]);
      next_tenant = 1;
      next_others = 0;
      next_first = -1;
      tenant_held[1] = 1'b0;
      waited = 0;
      while (next_tenant >= 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (next_tenant >= 0) fail("released tenant not dispatched");
      else if (next_others > 1)
        fail($sformatf("%0d steps of tenant 0 went before the released tenant", next_others));
      next_tenant = -1;
      repeat (500) @(posedge clk);
    end
    charge_min = 500;
    charge_max = 1500;
    drain(PHASE_LIMIT);

    // Wait-bound monitor: never with a huge quantum, surely with a tiny one
    phase_name = "overrun";
    if (overrun_count != 0)
      fail($sformatf("wait overrun with the largest quantum (%0d)", overrun_count));

    // A newcomer beside a backlogged tenant, every step of the same charge: a wait sees at
    // most one step of the other, so a quantum of one step never overruns and one array
    // cycle less does. Tenants 0 and 1 still carry the debt of the largest steps, so
    // tenants 2 and 3 run here.
    phase_name = "quantum";
    charge_min = 1000;
    charge_max = 1000;
    cfg.quantum = QUANTUM_W'(1000);
    clear_tenants();
    set_tenant(2, 4, MAX_TENANT_JOBS, 2, 3, 8, 16, 0, 0);
    set_tenant(3, 4, 60, 1, 1, 1, 2, 150, 600);
    watch_tenant = 3;
    watch_arrivals = 0;
    watch_overtaken = 0;
    repeat (20000) @(posedge clk);
    if (overrun_count != 0)
      fail($sformatf("wait overrun with a quantum of one step (%0d)", overrun_count));
    cfg.quantum = QUANTUM_W'(999);
    watch_overtaken = 0;
    repeat (20000) @(posedge clk);
    $display("quantum: %0d newcomer waits checked, %0d of them behind a step of the other tenant, %0d overruns",
             watch_arrivals, watch_overtaken, overrun_count);
    if (watch_overtaken == 0) fail("no newcomer wait behind a step of the other tenant");
    else if (overrun_count == 0) fail("no wait overrun with a quantum one cycle below the step");
    watch_tenant = -1;
    drain(PHASE_LIMIT);
    charge_min = 500;
    charge_max = 1500;

    // Three tenants without debt, unlike those of the phases above
    phase_name = "overrun";
    overrun_count = 0;
    cfg.quantum = QUANTUM_W'(1);
    clear_tenants();
    for (int t = 4; t < 7; t++) set_tenant(t, 4, MAX_TENANT_JOBS, 1, 2, 4, 8, 0, 0);
    repeat (3000) @(posedge clk);
    if (overrun_count == 0) fail("no wait overrun with quantum 1");
    drain(PHASE_LIMIT);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS sched (%0d steps, %0d jobs)", dispatch_count, jobs_ended);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 2_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
