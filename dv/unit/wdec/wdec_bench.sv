// Weight decoder bench: steps packed from the memory formats, DMA models, group and done checks
module wdec_bench
  import bnp_pkg::*;
#(
    parameter string NAME = "wdec"
);

  localparam int MAX_STEPS = 256;
  localparam int W8_GW = LANES * W8_ENTRY_W;
  localparam int W4_GW = LANES * W4_ENTRY_W;
  localparam int W4_FLAG_LSB = AXI_DATA_W - W4_FLAG_BITS;

  typedef enum int {
    E_NONE,
    E_EARLY,
    E_LATE,
    E_RESV,
    E_COL,
    E_DMA_W,
    E_DMA_B,
    E_KILL
  } fault_e;

  // One group as packed in memory, before the decoder
  typedef struct {
    logic [LANES-1:0][W8_W-1:0] weight;
    logic [LANES-1:0][OFFSET_W-1:0] offset;
    logic flag;
    logic [LANES-1:0] resv14;
    logic [LANES-1:0] resv15;
  } raw_group_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  bnp_step_if step ();
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_wgrp_if grp ();

  bnp_wdec u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .wgt_rd(wgt_rd),
      .bias_rd(bias_rd),
      .grp(grp)
  );

  tb_wdec_dma #(
      .MIN_LATENCY(4),
      .MAX_LATENCY(80)
  ) u_wgt_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (wgt_rd)
  );

  tb_wdec_dma #(
      .MIN_LATENCY(4),
      .MAX_LATENCY(40)
  ) u_bias_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (bias_rd)
  );

  // Expected groups of every step, flat
  wgroup_t expected[$];
  int st_start[MAX_STEPS];
  int st_count[MAX_STEPS];
  int st_bound[MAX_STEPS];
  int st_got[MAX_STEPS];
  fault_e st_fault[MAX_STEPS];
  status_e st_status[MAX_STEPS];
  step_cmd_t st_cmd[MAX_STEPS];
  int st_beats[MAX_STEPS][4];
  int st_asked[MAX_STEPS][4];
  int st_kill_at[MAX_STEPS];
  bit st_reported[MAX_STEPS];
  bit st_dropped[MAX_STEPS];

  int tag_step[STEP_TAGS];
  int order[$];
  int errors = 0;
  int steps_built = 0;
  int steps_checked = 0;
  int groups_checked = 0;
  int ready_pct = 100;
  longint cycle = 0;
  int seed = 1;
  int fault_hits[8];

  // Page steps place each matrix and bias array a few beats before the end of a 4 KB page
  localparam int PAGE_STEPS = 4;
  localparam int PAGE_BYTES = 1 << PAGE_4K_SHIFT;
  bit st_page[MAX_STEPS];
  longint unsigned st_offset[MAX_STEPS][4];
  int page_requests = 0;

  // Matrix area of a step: 0 gate weights, 1 projection weights, 2 gate bias, 3 projection bias
  function automatic longint unsigned area_base(input int sid, input int area);
    return (longint'(sid + 1) << 24) + (longint'(area) << 22);
  endfunction

  function automatic longint unsigned matrix_base(input int sid, input int area);
    return area_base(sid, area) + st_offset[sid][area];
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Build one matrix, pack it into memory and append its expected groups
  function automatic void build_matrix(
      input int sid, input bit proj_matrix, input int rows, input int kx, input int kh,
      input wfmt_e fmt, input int x_cols, input int h_first, input int h_cols,
      input layer_type_e ltype, input fault_e fault, input int fault_row, inout int bound);
    int gpr = (kx + kh) / LANES;
    int kxg = kx / LANES;
    int gpb = (fmt == WF_INT4) ? W4_GROUPS_PER_BEAT : W8_GROUPS_PER_BEAT;
    int groups = rows * gpr;
    int beats = (groups + gpb - 1) / gpb;
    int base_index = expected.size();
    int fault_group = -1;
    logic [AXI_DATA_W-1:0] beat_bits[];
    logic [ACC_W-1:0] bias[][2];
    raw_group_t raw;
    int area_w = proj_matrix ? 1 : 0;
    int area_b = proj_matrix ? 3 : 2;
    int bias_beats = (rows + BIAS_ROWS_PER_BEAT - 1) / BIAS_ROWS_PER_BEAT;

    if (st_page[sid]) begin
      int ahead;
      if (beats < 2 || bias_beats < 2) begin
        $fatal(1, "bench: page step %0d has %0d weight and %0d bias beats", sid, beats, bias_beats);
      end
      ahead = $urandom_range(1, (beats > 16) ? 15 : beats - 1);
      st_offset[sid][area_w] = PAGE_BYTES - BEAT_BYTES * ahead;
      st_offset[sid][area_b] = PAGE_BYTES - BEAT_BYTES * $urandom_range(1, bias_beats - 1);
    end

    beat_bits = new[beats];
    for (int b = 0; b < beats; b++) begin
      // Bits past the matrix's last group are random, except the INT4 reserved flags
      for (int w = 0; w < AXI_DATA_W / 32; w++) beat_bits[b][w*32+:32] = $urandom();
      if (fmt == WF_INT4) beat_bits[b][AXI_DATA_W-1:W4_FLAG_LSB] = '0;
    end
    bias = new[bias_beats * BIAS_ROWS_PER_BEAT];
    for (int r = 0; r < bias_beats * BIAS_ROWS_PER_BEAT; r++) begin
      bias[r][0] = $urandom();
      bias[r][1] = $urandom();
      if ($urandom_range(0, 7) == 0) bias[r][0] = {1'b0, {31{1'b1}}};
      if ($urandom_range(0, 7) == 0) bias[r][1] = {1'b1, {31{1'b0}}};
    end

    if (fault == E_EARLY || fault == E_LATE || fault == E_RESV || fault == E_COL) begin
      if (fault == E_EARLY) fault_group = fault_row * gpr + $urandom_range(0, gpr - 2);
      else if (fault == E_LATE) fault_group = fault_row * gpr + gpr - 1;
      else fault_group = fault_row * gpr + $urandom_range(0, gpr - 1);
    end

    for (int r = 0; r < rows; r++) begin
      for (int g = 0; g < gpr; g++) begin
        int gi = r * gpr + g;
        int beat = gi / gpb;
        int slot = gi % gpb;
        bit xpart = proj_matrix || (g < kxg);
        wgroup_t exp;
        raw.flag   = (g == gpr - 1);
        raw.resv14 = '0;
        raw.resv15 = '0;
        for (int j = 0; j < LANES; j++) begin
          int lo = xpart ? 0 : h_first / LANES;
          int hi = xpart ? x_cols / LANES - 1 : (h_first + h_cols) / LANES - 1;
          raw.offset[j] = OFFSET_W'($urandom_range(lo, hi));
          if (fmt == WF_INT4) raw.weight[j] = W8_W'($signed(4'($urandom())));
          else raw.weight[j] = W8_W'($urandom());
        end

        exp = '0;
        exp.tag = '0;
        exp.phase = proj_matrix ? PH_PROJ : PH_GATE;
        exp.part = xpart ? PART_X : PART_H;
        exp.sor = (g == 0);
        exp.eor = (g == gpr - 1);
        exp.row.kind = proj_matrix ? RK_PROJ : ((ltype == LT_FC) ? RK_FC : RK_GATE);
        if (proj_matrix || ltype == LT_FC) begin
          exp.row.gate  = '0;
          exp.row.index = ROW_W'(r);
        end else if (ltype == LT_GRU) begin
          exp.row.gate  = 2'(r % 3);
          exp.row.index = ROW_W'(r / 3);
        end else begin
          exp.row.gate  = 2'(r % 4);
          exp.row.index = ROW_W'(r / 4);
        end
        exp.row.last = (r == rows - 1);
        exp.weight   = raw.weight;
        exp.offset   = raw.offset;
        if (exp.eor) begin
          exp.bias_x = bias[r][0];
          exp.bias_h = bias[r][1];
        end
        expected.push_back(exp);

        // Planted format fault
        if (gi == fault_group) begin
          int lane = $urandom_range(0, LANES - 1);
          case (fault)
            E_EARLY: raw.flag = 1'b1;
            E_LATE:  raw.flag = 1'b0;
            E_RESV: begin
              if (fmt == WF_INT4) begin
                beat_bits[beat][W4_FLAG_LSB+gpb+$urandom_range(0, W4_FLAG_BITS-gpb-1)] = 1'b1;
              end else if (lane != 0 && $urandom_range(0, 1) == 1) begin
                raw.resv15[lane] = 1'b1;
              end else begin
                raw.resv14[lane] = 1'b1;
              end
            end
            E_COL: begin
              if (xpart) begin
                raw.offset[lane] = OFFSET_W'($urandom_range(x_cols / LANES, BANK_DEPTH - 1));
              end else begin
                raw.offset[lane] = OFFSET_W'($urandom_range(0, h_first / LANES - 1));
              end
            end
            default: ;
          endcase
          if (fmt == WF_INT4 && fault == E_RESV) bound = base_index + (beat * gpb);
          else bound = base_index + gi;
        end

        // Pack the group
        if (fmt == WF_INT4) begin
          for (int j = 0; j < LANES; j++) begin
            beat_bits[beat][slot*W4_GW+j*W4_ENTRY_W+:W4_ENTRY_W] = {
              raw.offset[j], raw.weight[j][3:0]
            };
          end
          beat_bits[beat][W4_FLAG_LSB+slot] = raw.flag;
        end else begin
          for (int j = 0; j < LANES; j++) begin
            beat_bits[beat][slot*W8_GW+j*W8_ENTRY_W+:W8_ENTRY_W] = {
              (j == 0) ? raw.flag : raw.resv15[j], raw.resv14[j], raw.offset[j], raw.weight[j]
            };
          end
        end
      end
    end

    // Bus faults
    if (fault == E_DMA_W) begin
      int b = $urandom_range(0, beats - 1);
      u_wgt_mem.set_bad(matrix_base(sid, area_w) + longint'(b) * BEAT_BYTES, ($urandom_range(0, 1
                        ) == 1) ? DE_WINDOW : DE_BUS);
      bound = base_index + b * gpb;
    end
    if (fault == E_DMA_B) begin
      int b = $urandom_range(0, bias_beats - 1);
      u_bias_mem.set_bad(matrix_base(sid, area_b) + longint'(b) * BEAT_BYTES, ($urandom_range(0, 1
                         ) == 1) ? DE_WINDOW : DE_BUS);
      bound = base_index + (b * BIAS_ROWS_PER_BEAT + 1) * gpr - 1;
    end

    for (int b = 0; b < beats; b++) begin
      u_wgt_mem.write_beat(matrix_base(sid, area_w) + longint'(b) * BEAT_BYTES, beat_bits[b]);
    end
    for (int b = 0; b < bias_beats; b++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int r = 0; r < BIAS_ROWS_PER_BEAT; r++) begin
        data[r*64+:64] = {bias[b*BIAS_ROWS_PER_BEAT+r][1], bias[b*BIAS_ROWS_PER_BEAT+r][0]};
      end
      u_bias_mem.write_beat(matrix_base(sid, area_b) + longint'(b) * BEAT_BYTES, data);
    end
    st_beats[sid][area_w] = beats;
    st_beats[sid][area_b] = bias_beats;
  endfunction

  // Random layer for one step
  function automatic void build_step(input int sid, input fault_e fault, input bit perf,
                                     input int page = -1);
    step_cmd_t cmd;
    int in_w, cells, proj, rec, rows, kx, kh, kp;
    int bound;
    bit dense = ($urandom_range(0, 3) == 0);
    bit fault_in_proj;
    int max_in = (MAX_COLS / LANES > 6) ? 6 : MAX_COLS / LANES / 2;

    cmd = '0;
    cmd.ltype = layer_type_e'($urandom_range(0, 3));
    cmd.gate_fmt = wfmt_e'($urandom_range(0, 1));
    cmd.proj_fmt = wfmt_e'($urandom_range(0, 1));
    in_w = LANES * $urandom_range(1, max_in);
    cells = LANES * $urandom_range(1, 3);
    proj = (cmd.ltype == LT_PLSTM) ? LANES * $urandom_range(1, 3) : 0;
    case (cmd.ltype)
      LT_PLSTM: rec = proj;
      LT_FC: rec = 0;
      default: rec = cells;
    endcase
    case (cmd.ltype)
      LT_LSTM, LT_PLSTM: rows = 4 * cells;
      LT_GRU: rows = 3 * cells;
      default: rows = cells;
    endcase
    kx = dense ? in_w : LANES * $urandom_range(0, in_w / LANES);
    kh = dense ? rec : LANES * $urandom_range(0, rec / LANES);
    if (kx + kh == 0) kx = LANES;
    kp = (cmd.ltype == LT_PLSTM) ? LANES * $urandom_range(1, cells / LANES) : 0;
    if (perf) begin
      cmd.ltype = LT_LSTM;
      cmd.gate_fmt = WF_INT8;
      in_w = 4 * LANES;
      cells = 3 * LANES;
      proj = 0;
      rec = cells;
      rows = 4 * cells;
      kx = 2 * LANES;
      kh = 2 * LANES;
      kp = 0;
    end
    if (page >= 0) begin
      cmd.ltype = (page == 1) ? LT_GRU : ((page >= 2) ? LT_PLSTM : LT_LSTM);
      cmd.gate_fmt = wfmt_e'(page % 2);
      cmd.proj_fmt = wfmt_e'(1 - page % 2);
      in_w = 6 * LANES;
      cells = 3 * LANES;
      proj = (cmd.ltype == LT_PLSTM) ? 3 * LANES : 0;
      rec = (cmd.ltype == LT_PLSTM) ? proj : cells;
      rows = (cmd.ltype == LT_GRU) ? 3 * cells : 4 * cells;
      kx = in_w;
      kh = rec;
      kp = (cmd.ltype == LT_PLSTM) ? cells : 0;
    end
    if (fault == E_EARLY && kx + kh < 2 * LANES) begin
      if (kx + LANES <= in_w) kx = kx + LANES;
      else if (kh + LANES <= rec) kh = kh + LANES;
      else fault = E_LATE;
    end

    cmd.in_width = DIM_W'(in_w);
    cmd.rec_width = DIM_W'(rec);
    cmd.cells = DIM_W'(cells);
    cmd.proj = DIM_W'(proj);
    cmd.gate_rows = ROW_W'(rows);
    cmd.k_x = K_W'(kx);
    cmd.k_h = K_W'(kh);
    cmd.k_p = K_W'(kp);
    cmd.tenant = TENANT_W'($urandom());
    cmd.slot = SLOT_W'($urandom());
    st_page[sid] = (page >= 0);
    for (int a = 0; a < 4; a++) begin
      st_beats[sid][a]  = 0;
      st_asked[sid][a]  = 0;
      st_offset[sid][a] = 0;
    end
    st_start[sid] = expected.size();
    fault_in_proj = (cmd.ltype == LT_PLSTM) && ($urandom_range(0, 1) == 1);
    bound = -1;
    if (fault == E_EARLY && fault_in_proj && kp < 2 * LANES) fault_in_proj = 1'b0;
    build_matrix(sid, 1'b0, rows, kx, kh, cmd.gate_fmt, in_w, in_w, rec, cmd.ltype,
                 fault_in_proj ? E_NONE : fault, $urandom_range(0, rows - 1), bound);
    if (cmd.ltype == LT_PLSTM) begin
      build_matrix(sid, 1'b1, proj, kp, 0, cmd.proj_fmt, cells, cells, 0, cmd.ltype,
                   fault_in_proj ? fault : E_NONE, $urandom_range(0, proj - 1), bound);
    end
    cmd.gate_wptr = AXI_ADDR_W'(matrix_base(sid, 0));
    cmd.proj_wptr = AXI_ADDR_W'(matrix_base(sid, 1));
    cmd.gate_bptr = AXI_ADDR_W'(matrix_base(sid, 2));
    cmd.proj_bptr = AXI_ADDR_W'(matrix_base(sid, 3));
    st_count[sid] = expected.size() - st_start[sid];
    st_cmd[sid] = cmd;
    st_fault[sid] = fault;
    st_got[sid] = 0;
    st_reported[sid] = 1'b0;
    st_dropped[sid] = 1'b0;
    st_kill_at[sid] = -1;
    if (fault == E_KILL) begin
      st_kill_at[sid] = $urandom_range(1, (st_count[sid] + 1) / 2);
    end
    st_bound[sid] = (fault == E_NONE || fault == E_KILL) ? st_count[sid] : (bound - st_start[sid]);
    if (fault != E_NONE && fault != E_KILL && st_bound[sid] < 0) begin
      $fatal(1, "bench: fault %s of step %0d was not planted", fault.name(), sid);
    end
  endfunction

  // Request address check: every request continues its area and stays inside it
  task automatic check_request(input dma_req_t req, input bit bias_client);
    longint unsigned addr = longint'(req.addr);
    int sid = int'(addr >> 24) - 1;
    int area = int'((addr >> 22) & 3);
    longint unsigned base;
    int first;
    int beats = int'(req.beats_m1) + 1;
    if (sid < 0 || sid >= steps_built || (area >= 2) != bias_client) begin
      fail($sformatf("request to unknown area %h", addr));
      return;
    end
    base  = matrix_base(sid, area);
    first = int'((addr - base) >> BEAT_SHIFT);
    if (st_page[sid] && !bias_client && (addr >> PAGE_4K_SHIFT) != (base >> PAGE_4K_SHIFT)) begin
      page_requests++;
    end
    if (addr[BEAT_SHIFT-1:0] != 0) fail($sformatf("unaligned request %h", addr));
    if (beats > AXI_MAX_BEATS) fail($sformatf("request of %0d beats", beats));
    if (first != st_asked[sid][area]) begin
      fail($sformatf(
           "step %0d area %0d asks beat %0d, expected %0d", sid, area, first, st_asked[sid][area]));
    end
    st_asked[sid][area] = first + beats;
    if (st_asked[sid][area] > st_beats[sid][area]) begin
      fail($sformatf("step %0d area %0d asks past its %0d beats", sid, area, st_beats[sid][area]));
    end
    if (req.tenant != st_cmd[sid].tenant || req.slot != st_cmd[sid].slot || !req.slot_valid) begin
      fail($sformatf("step %0d request with wrong tenant or slot", sid));
    end
  endtask

  function automatic void check_group(input wgroup_t got);
    int sid = tag_step[got.tag];
    wgroup_t exp;
    if (sid < 0) begin
      fail($sformatf("group with tag %0d of no step in flight", got.tag));
      return;
    end
    if (st_got[sid] >= st_bound[sid]) begin
      fail($sformatf(
           "step %0d (%s): group %0d past its bound %0d",
           sid,
           st_fault[sid].name(),
           st_got[sid],
           st_bound[sid]
           ));
      return;
    end
    exp = expected[st_start[sid]+st_got[sid]];
    exp.tag = got.tag;
    exp.row.tag = got.tag;
    if (got !== exp) begin
      fail($sformatf("step %0d group %0d: got %p expected %p", sid, st_got[sid], got, exp));
    end
    st_got[sid]++;
    groups_checked++;
  endfunction

  function automatic void check_done(input logic [TAG_W-1:0] tag, input status_e status);
    int sid;
    status_e want;
    if (order.size() == 0) begin
      fail("done with no step in flight");
      return;
    end
    sid = order.pop_front();
    if (tag != st_cmd[sid].tag) fail($sformatf("done tag %0d, expected step %0d", tag, sid));
    case (st_fault[sid])
      E_NONE: want = ST_OK;
      E_EARLY, E_LATE, E_RESV, E_COL: want = ST_FORMAT;
      E_KILL: want = ST_ABORTED;
      default: want = ST_OK;
    endcase
    if (st_fault[sid] == E_DMA_W || st_fault[sid] == E_DMA_B) begin
      if (status != ST_WINDOW && status != ST_BUS) begin
        fail($sformatf("step %0d: status %s after a bus fault", sid, status.name()));
      end
    end else if (st_fault[sid] == E_KILL && status == ST_OK) begin
      if (st_got[sid] != st_count[sid]) fail($sformatf("step %0d killed, OK but short", sid));
    end else if (status != want) begin
      fail($sformatf(
           "step %0d (%s): status %s, expected %s",
           sid,
           st_fault[sid].name(),
           status.name(),
           want.name()
           ));
    end
    if (status == ST_OK) begin
      if (st_got[sid] != st_count[sid]) begin
        fail($sformatf("step %0d OK after %0d of %0d groups", sid, st_got[sid], st_count[sid]));
      end
      for (int a = 0; a < 4; a++) begin
        if (st_asked[sid][a] != st_beats[sid][a]) begin
          fail($sformatf(
               "step %0d area %0d: %0d of %0d beats requested",
               sid,
               a,
               st_asked[sid][a],
               st_beats[sid][a]
               ));
        end
      end
    end else if (st_fault[sid] != E_KILL) begin
      fault_hits[st_fault[sid]]++;
    end else begin
      fault_hits[E_KILL]++;
    end
    st_reported[sid] = 1'b1;
    tag_step[tag] = -1;
    steps_checked++;
  endfunction

  // Groups of the throughput step
  int perf_step = -1;
  int perf_groups = 0;
  longint perf_start = 0;
  longint perf_last = 0;
  always @(posedge clk) begin
    if (rst_n && grp.valid && grp.ready && perf_step >= 0 && tag_step[grp.group.tag] == perf_step) begin
      if (perf_groups == 0) perf_start = cycle;
      perf_last = cycle;
      perf_groups++;
    end
  end

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (wgt_rd.req_valid && wgt_rd.req_ready) check_request(wgt_rd.req, 1'b0);
      if (bias_rd.req_valid && bias_rd.req_ready) check_request(bias_rd.req, 1'b1);
      if (grp.valid && grp.ready) check_group(grp.group);
      if (step.done_valid) check_done(step.done_tag, step.done_status);
    end
    grp.ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // Kill the marked steps after a number of their groups
  always @(posedge clk) begin
    step.kill_valid <= 1'b0;
    if (rst_n) begin
      foreach (order[i]) begin
        int sid;
        sid = order[i];
        if (st_kill_at[sid] >= 0 && st_got[sid] >= st_kill_at[sid] && !st_reported[sid]) begin
          step.kill_valid <= 1'b1;
          step.kill_tag   <= st_cmd[sid].tag;
          st_kill_at[sid] = -1;
          break;
        end
      end
    end
  end

  // Scheduler side: a command whenever the unit has room
  task automatic issue_step(input int sid);
    int tag = -1;
    while (tag < 0) begin
      @(negedge clk);
      for (int t = 0; t < STEP_TAGS; t++) begin
        if (tag < 0 && tag_step[(sid+t)%STEP_TAGS] < 0) tag = (sid + t) % STEP_TAGS;
      end
      if (!step.cmd_ready) tag = -1;
    end
    st_cmd[sid].tag = TAG_W'(tag);
    tag_step[tag]   = sid;
    order.push_back(sid);
    step.cmd = st_cmd[sid];
    step.cmd_valid = 1'b1;
    @(negedge clk);
    step.cmd_valid = 1'b0;
    repeat ($urandom_range(0, 30)) @(negedge clk);
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while (order.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (order.size() != 0) fail($sformatf("%0d steps not reported", order.size()));
  endtask

  fault_e plan[$];

  initial begin
    int steps;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    steps = 48;
    void'($value$plusargs("steps=%d", steps));
    for (int t = 0; t < STEP_TAGS; t++) tag_step[t] = -1;
    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    grp.ready = 1'b1;

    // Every fault kind at least twice, the rest clean
    for (int f = 1; f < 8; f++) begin
      for (int n = 0; n < ((steps / 16 > 2) ? steps / 16 : 2); n++) plan.push_back(fault_e'(f));
    end
    while (plan.size() < steps) plan.push_back(E_NONE);
    plan.shuffle();
    // Two clean steps lead, so the reset in mid-traffic hits a running stream
    plan.push_front(E_NONE);
    plan.push_front(E_NONE);

    foreach (plan[i]) begin
      build_step(steps_built, plan[i], 1'b0);
      steps_built++;
    end
    for (int page = 0; page < PAGE_STEPS; page++) begin
      build_step(steps_built, E_NONE, 1'b0, page);
      steps_built++;
    end
    // Throughput step: INT8 rows of four groups, no gaps anywhere
    perf_step = steps_built;
    build_step(steps_built, E_NONE, 1'b1);
    steps_built++;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic
    issue_step(0);
    issue_step(1);
    while (st_got[0] < st_count[0] / 2) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    while (order.size() != 0) begin
      int sid;
      sid = order.pop_front();
      st_dropped[sid] = 1'b1;
      tag_step[st_cmd[sid].tag] = -1;
    end
    // The dropped steps' areas are requested again from the start
    for (int sid = 0; sid < 2; sid++) begin
      for (int a = 0; a < 4; a++) st_asked[sid][a] = 0;
      st_got[sid] = 0;
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int sid = 0; sid < perf_step; sid++) begin
      case (sid % 4)
        0: ready_pct = 100;
        1: ready_pct = 70;
        2: ready_pct = 30;
        default: ready_pct = 90;
      endcase
      u_wgt_mem.gap_pct = (sid % 3 == 0) ? 0 : 30;
      u_bias_mem.ready_pct = (sid % 5 == 0) ? 100 : 60;
      issue_step(sid);
    end
    drain(200000);
    ready_pct = 100;
    u_wgt_mem.gap_pct = 0;
    u_wgt_mem.ready_pct = 100;
    u_bias_mem.gap_pct = 0;
    u_bias_mem.ready_pct = 100;
    repeat (2) @(negedge clk);
    issue_step(perf_step);
    drain(200000);
    repeat (200) @(posedge clk);
    if (perf_groups != st_count[perf_step]) fail("throughput step incomplete");
    else if (real'(perf_groups) / real'(perf_last - perf_start + 1) < 0.95) begin
      fail($sformatf("throughput step: %0d groups took %0d cycles", perf_groups,
                     perf_last - perf_start + 1));
    end
    $display("%s: throughput step %0d groups in %0d cycles", NAME, perf_groups,
             perf_last - perf_start + 1);

    if (u_wgt_mem.outstanding() != 0 || u_bias_mem.outstanding() != 0) begin
      fail("DMA requests still outstanding at the end");
    end
    if (grp.valid || wgt_rd.req_valid || bias_rd.req_valid) fail("decoder not idle at the end");
    for (int f = 1; f < 8; f++) begin
      if (fault_hits[f] == 0) fail($sformatf("fault %s never seen", fault_e'(f)));
    end
    if (page_requests == 0) fail("no weight request of a page step started past its first page");
    $display("%s: %0d weight requests of page steps past their first page", NAME, page_requests);
    $display("%s: %0d steps, %0d groups checked, %0d cycles, LANES %0d", NAME, steps_checked,
             groups_checked, cycle, LANES);
    if (errors != 0) $fatal(1, "FAIL %s with %0d errors", NAME, errors);
    $display("PASS %s", NAME);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $fatal(1, "FAIL %s watchdog", NAME);
  end

endmodule
