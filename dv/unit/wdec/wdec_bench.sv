// Weight decoder bench: steps packed from the memory formats, DMA models, group checks per
// engine against the bench's own deal of units, done checks and group rate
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

  // Directed layer shapes
  typedef enum int {
    SH_RANDOM,
    SH_ODD_LSTM,
    SH_ONE_CELL,
    SH_ONE_GRU,
    SH_PROJ_ONE,
    SH_FC_ONE,
    SH_FC_THREE,
    SH_GRU_ODD,
    SH_PERF8,
    SH_PERF4,
    SH_DENSE4,
    SH_LONG,
    SH_SHORT,
    SH_BIAS
  } shape_e;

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
  bnp_wgrp_if grp[ENGINES] ();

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

  // Expected groups of every step, flat in stream order and dealt to the engines
  wgroup_t expected[$];
  int exp_engine[$];
  wgroup_t dealt[ENGINES][$];
  int st_start[MAX_STEPS];
  int st_count[MAX_STEPS];
  int st_bound[MAX_STEPS];
  int st_got[MAX_STEPS];
  int st_start_e[MAX_STEPS][ENGINES];
  int st_count_e[MAX_STEPS][ENGINES];
  int st_bound_e[MAX_STEPS][ENGINES];
  int st_got_e[MAX_STEPS][ENGINES];
  fault_e st_fault[MAX_STEPS];
  status_e st_status[MAX_STEPS];
  step_cmd_t st_cmd[MAX_STEPS];
  int st_beats[MAX_STEPS][4];
  int st_asked[MAX_STEPS][4];
  int st_kill_at[MAX_STEPS];
  longint st_kill_cycle[MAX_STEPS];
  bit st_reported[MAX_STEPS];
  bit st_dropped[MAX_STEPS];

  int tag_step[STEP_TAGS];
  int order[$];
  int errors = 0;
  int steps_built = 0;
  int steps_checked = 0;
  int groups_checked = 0;
  int ready_pct[ENGINES] = '{100, 100};
  longint cycle = 0;
  int seed = 1;
  int fault_hits[8];
  int st_fault_engine[MAX_STEPS];
  int format_fault_engine[ENGINES];

  // Page steps place each matrix and bias array a few beats before the end of a 4 KB page,
  // and half of the other random steps place each of theirs at a random beat of a page
  localparam int PAGE_STEPS = 4;
  localparam int PAGE_BYTES = 1 << PAGE_4K_SHIFT;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  bit st_page[MAX_STEPS];
  bit st_placed[MAX_STEPS];
  shape_e st_shape[MAX_STEPS];
  longint unsigned st_offset[MAX_STEPS][4];
  int page_requests = 0;
  int cut_requests[2];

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
      input int units, input int rows_per_unit, input fault_e fault, input int fault_row,
      inout int bound);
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
    end else if (st_placed[sid]) begin
      st_offset[sid][area_w] = BEAT_BYTES * $urandom_range(0, PAGE_BEATS - 1);
      st_offset[sid][area_b] = BEAT_BYTES * $urandom_range(0, PAGE_BEATS - 1);
    end else if (st_shape[sid] == SH_BIAS) begin
      st_offset[sid][area_b] = PAGE_BYTES - BEAT_BYTES;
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
      st_fault_engine[sid] = (fault_row / rows_per_unit) % 2;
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
        // Lane j holds columns j, j + LANES and so on, so its range is its own
        for (int j = 0; j < LANES; j++) begin
          int lo = xpart ? 0 : (h_first - j + LANES - 1) / LANES;
          int hi = xpart ? (x_cols - 1 - j) / LANES : (h_first + h_cols - 1 - j) / LANES;
          if (hi < lo) $fatal(1, "bench: lane %0d has no column", j);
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
        exp.row.kind = proj_matrix ? RK_PROJ : ((rows_per_unit == 1) ? RK_FC : RK_GATE);
        exp.row.gate = 2'(r % rows_per_unit);
        exp.row.index = ROW_W'(r / rows_per_unit);
        // Each engine's own last row of the phase
        exp.row.last = (r % rows_per_unit == rows_per_unit - 1) && (r / rows_per_unit + 2 >= units);
        exp.weight   = raw.weight;
        exp.offset   = raw.offset;
        if (exp.eor) begin
          exp.bias_x = bias[r][0];
          exp.bias_h = bias[r][1];
        end
        expected.push_back(exp);
        exp_engine.push_back((r / rows_per_unit) % 2);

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
                raw.offset[lane] = OFFSET_W'($urandom_range((x_cols - lane + LANES - 1) / LANES,
                                                            BANK_DEPTH - 1));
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

  // Layer for one step: random, a page-crossing one or a directed shape
  function automatic void build_step(input int sid, input fault_e fault,
                                     input shape_e shape = SH_RANDOM, input int page = -1);
    step_cmd_t cmd;
    int in_w, cells, proj, rec, rows, kx, kh, kp, rows_per_unit;
    int bound;
    bit dense = ($urandom_range(0, 3) == 0);
    bit fault_in_proj;
    int max_in = (MAX_COLS / LANES > 6) ? 6 : MAX_COLS / LANES / 2;

    cmd = '0;
    cmd.ltype = layer_type_e'($urandom_range(0, 3));
    cmd.gate_fmt = wfmt_e'($urandom_range(0, 1));
    cmd.proj_fmt = wfmt_e'($urandom_range(0, 1));
    in_w = LANES * $urandom_range(1, max_in);
    // Any cell count, so both parities of the unit count come up. A projection reads
    // K_p of the cells, so a projected LSTM has at least LANES of them.
    cells = $urandom_range((cmd.ltype == LT_PLSTM) ? LANES : 1, 3 * LANES);
    proj = (cmd.ltype == LT_PLSTM) ? $urandom_range(1, 3 * LANES) : 0;
    kx = -1;
    kh = -1;
    kp = -1;
    case (shape)
      SH_ODD_LSTM: begin
        cmd.ltype = LT_LSTM;
        cells = 2 * LANES + 1;
        kx = LANES;
        kh = LANES;
      end
      SH_ONE_CELL: begin
        cmd.ltype = LT_LSTM;
        cells = 1;
      end
      SH_ONE_GRU: begin
        cmd.ltype = LT_GRU;
        cells = 1;
      end
      SH_PROJ_ONE: begin
        cmd.ltype = LT_PLSTM;
        cells = LANES + 3;
        proj = 1;
      end
      SH_FC_ONE: begin
        cmd.ltype = LT_FC;
        cells = 1;
      end
      SH_FC_THREE: begin
        cmd.ltype = LT_FC;
        cells = 3;
        kx = LANES;
      end
      SH_GRU_ODD: begin
        cmd.ltype = LT_GRU;
        in_w = 2 * LANES;
        cells = 2 * LANES + 1;
        kx = 2 * LANES;
        kh = LANES;
      end
      SH_PERF8, SH_PERF4, SH_LONG: begin
        cmd.ltype = LT_LSTM;
        cmd.gate_fmt = (shape == SH_PERF4) ? WF_INT4 : WF_INT8;
        in_w = 4 * LANES;
        cells = 128;
        kx = 2 * LANES;
        kh = 2 * LANES;
      end
      // Fits whole into both group queues, with room behind it for the next step
      SH_SHORT: begin
        cmd.ltype = LT_LSTM;
        in_w = 2 * LANES;
        cells = 11;
        kx = 2 * LANES;
        kh = 0;
      end
      // Bias arrays of 10 and 2 beats, each cut a beat before a page end into bursts of
      // 1, 8 and 1 beats and of 1 and 1, so two steps ask for ten short bursts
      SH_BIAS: begin
        cmd.ltype = LT_PLSTM;
        in_w = LANES;
        cells = 10 * BIAS_ROWS_PER_BEAT / 4;
        proj = 2 * BIAS_ROWS_PER_BEAT;
        kx = LANES;
        kh = 0;
        kp = LANES;
      end
      SH_DENSE4: begin
        cmd.ltype = LT_LSTM;
        cmd.gate_fmt = WF_INT4;
        in_w = MAX_COLS / 2;
        cells = MAX_COLS / 2;
        kx = in_w;
        kh = cells;
      end
      default: ;
    endcase
    if (cmd.ltype != LT_PLSTM) proj = 0;
    case (cmd.ltype)
      LT_PLSTM: rec = proj;
      LT_FC: rec = 0;
      default: rec = cells;
    endcase
    case (cmd.ltype)
      LT_LSTM, LT_PLSTM: rows_per_unit = 4;
      LT_GRU: rows_per_unit = 3;
      default: rows_per_unit = 1;
    endcase
    rows = rows_per_unit * cells;
    if (kx < 0) kx = dense ? in_w : LANES * $urandom_range(0, in_w / LANES);
    if (kh < 0) kh = (dense && rec % LANES == 0) ? rec : LANES * $urandom_range(0, rec / LANES);
    if (kx + kh == 0) kx = LANES;
    if (kp < 0) kp = (cmd.ltype == LT_PLSTM) ? LANES * $urandom_range(1, cells / LANES) : 0;
    if (page >= 0) begin
      cmd.ltype = (page == 1) ? LT_GRU : ((page >= 2) ? LT_PLSTM : LT_LSTM);
      cmd.gate_fmt = wfmt_e'(page % 2);
      cmd.proj_fmt = wfmt_e'(1 - page % 2);
      in_w = 6 * LANES;
      cells = 3 * LANES;
      proj = (cmd.ltype == LT_PLSTM) ? 3 * LANES : 0;
      rec = (cmd.ltype == LT_PLSTM) ? proj : cells;
      rows_per_unit = (cmd.ltype == LT_GRU) ? 3 : 4;
      rows = rows_per_unit * cells;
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
    st_placed[sid] = (page < 0) && (shape == SH_RANDOM) && ($urandom_range(0, 1) == 1);
    st_shape[sid] = shape;
    for (int a = 0; a < 4; a++) begin
      st_beats[sid][a]  = 0;
      st_asked[sid][a]  = 0;
      st_offset[sid][a] = 0;
    end
    st_start[sid] = expected.size();
    fault_in_proj = (cmd.ltype == LT_PLSTM) && ($urandom_range(0, 1) == 1);
    bound = -1;
    if (fault == E_EARLY && fault_in_proj && kp < 2 * LANES) fault_in_proj = 1'b0;
    build_matrix(sid, 1'b0, rows, kx, kh, cmd.gate_fmt, in_w, in_w, rec, cells, rows_per_unit,
                 fault_in_proj ? E_NONE : fault, $urandom_range(0, rows - 1), bound);
    if (cmd.ltype == LT_PLSTM) begin
      build_matrix(sid, 1'b1, proj, kp, 0, cmd.proj_fmt, cells, cells, 0, proj, 1,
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
    st_kill_cycle[sid] = -1;
    if (fault == E_KILL) begin
      st_kill_at[sid] = $urandom_range(1, (st_count[sid] + 1) / 2);
    end
    st_bound[sid] = (fault == E_NONE || fault == E_KILL) ? st_count[sid] : (bound - st_start[sid]);
    if (fault != E_NONE && fault != E_KILL && st_bound[sid] < 0) begin
      $fatal(1, "bench: fault %s of step %0d was not planted", fault.name(), sid);
    end

    // Deal the step's groups to the engines, each bound counting its groups ahead of
    // the step's bound
    for (int e = 0; e < ENGINES; e++) begin
      st_start_e[sid][e] = dealt[e].size();
      st_count_e[sid][e] = 0;
      st_bound_e[sid][e] = 0;
      st_got_e[sid][e] = 0;
    end
    for (int i = 0; i < st_count[sid]; i++) begin
      int e = exp_engine[st_start[sid]+i];
      dealt[e].push_back(expected[st_start[sid]+i]);
      st_count_e[sid][e]++;
      if (i < st_bound[sid]) st_bound_e[sid][e]++;
    end
  endfunction

  // Step of an address of the bench's memory map
  function automatic int step_of(input longint unsigned addr);
    return int'(addr >> 24) - 1;
  endfunction

  // Size of the request for an area from beat first on: the largest burst cut at the end
  // of the area and at the end of the 4 KB page
  function automatic int burst_at(input int sid, input int area, input int first, input int most);
    longint unsigned addr = matrix_base(sid, area) + longint'(first) * BEAT_BYTES;
    int page_left = PAGE_BEATS - int'((addr % PAGE_BYTES) / BEAT_BYTES);
    int burst = st_beats[sid][area] - first;
    if (burst > most) burst = most;
    if (burst > page_left) burst = page_left;
    return burst;
  endfunction

  // Request check: every request continues its area and stays inside it. Its size is the
  // largest burst (16 beats, 8 for biases) cut at the end of the area and at the end of
  // the 4 KB page.
  task automatic check_request(input dma_req_t req, input bit bias_client);
    longint unsigned addr = longint'(req.addr);
    int sid = step_of(addr);
    int area = int'((addr >> 22) & 3);
    longint unsigned base;
    int first;
    int beats = int'(req.beats_m1) + 1;
    int page_left = PAGE_BEATS - int'((addr % PAGE_BYTES) / BEAT_BYTES);
    int most = bias_client ? BIAS_MAX_BEATS : AXI_MAX_BEATS;
    int want;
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
    if (bias_client && beats > BIAS_MAX_BEATS) fail($sformatf("bias request of %0d beats", beats));
    if (bias_client && beats > bias_beats_max) bias_beats_max = beats;
    if (first != st_asked[sid][area]) begin
      fail($sformatf(
           "step %0d area %0d asks beat %0d, expected %0d", sid, area, first, st_asked[sid][area]));
    end
    if ((addr % PAGE_BYTES) + longint'(beats) * BEAT_BYTES > PAGE_BYTES) begin
      fail($sformatf("request of %0d beats at %h crosses a 4 KB page", beats, addr));
    end
    want = burst_at(sid, area, first, most);
    if (want == page_left && page_left < most && page_left < st_beats[sid][area] - first) begin
      cut_requests[bias_client]++;
    end
    if (beats != want) begin
      fail($sformatf("step %0d area %0d: request of %0d beats at beat %0d, expected %0d", sid,
                     area, beats, first, want));
    end
    st_asked[sid][area] = first + beats;
    if (st_asked[sid][area] > st_beats[sid][area]) begin
      fail($sformatf("step %0d area %0d asks past its %0d beats", sid, area, st_beats[sid][area]));
    end
    if (req.tenant != st_cmd[sid].tenant || req.slot != st_cmd[sid].slot || !req.slot_valid) begin
      fail($sformatf("step %0d request with wrong tenant or slot", sid));
    end
  endtask

  function automatic void check_group(input int e, input wgroup_t got);
    int sid = tag_step[got.tag];
    wgroup_t exp;
    if (sid < 0) begin
      fail($sformatf("engine %0d: group with tag %0d of no step in flight", e, got.tag));
      return;
    end
    if (st_got_e[sid][e] >= st_bound_e[sid][e]) begin
      fail($sformatf(
           "step %0d (%s): engine %0d group %0d past its bound %0d",
           sid,
           st_fault[sid].name(),
           e,
           st_got_e[sid][e],
           st_bound_e[sid][e]
           ));
      return;
    end
    // The kill drops the step's groups from both queues at the edge that sees it, so only
    // the head group taken at that edge may still pass
    if (st_kill_cycle[sid] >= 0 && cycle > st_kill_cycle[sid] + 1) begin
      fail($sformatf("step %0d engine %0d: group taken %0d cycles after its kill", sid, e,
                     cycle - st_kill_cycle[sid]));
    end
    exp = dealt[e][st_start_e[sid][e]+st_got_e[sid][e]];
    exp.tag = got.tag;
    exp.row.tag = got.tag;
    if (got !== exp) begin
      fail($sformatf("step %0d engine %0d group %0d: got %p expected %p", sid, e,
                     st_got_e[sid][e], got, exp));
    end
    st_got_e[sid][e]++;
    st_got[sid]++;
    groups_checked++;
    engine_groups[e]++;
    if (got.eor && got.row.last) engine_last_rows[e]++;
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
      for (int e = 0; e < ENGINES; e++) begin
        if (st_got_e[sid][e] != st_count_e[sid][e]) begin
          fail($sformatf("step %0d OK after %0d of engine %0d's %0d groups", sid,
                         st_got_e[sid][e], e, st_count_e[sid][e]));
        end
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
      if (st_count_e[sid][1] == 0) one_engine_steps++;
      shape_ok[st_shape[sid]]++;
    end else if (st_fault[sid] != E_KILL) begin
      fault_hits[st_fault[sid]]++;
      if (status == ST_FORMAT) format_fault_engine[st_fault_engine[sid]]++;
    end else begin
      fault_hits[E_KILL]++;
    end
    st_reported[sid] = 1'b1;
    st_status[sid] = status;
    tag_step[tag] = -1;
    steps_checked++;
  endfunction

  // Group rate of the measured steps: takes per engine between the first and last take
  int perf_step = -1;
  int perf_groups[ENGINES];
  longint perf_first[ENGINES];
  longint perf_last[ENGINES];
  int one_engine_steps = 0;

  // Coverage of the decoder's own cases, read from its state: never an expected value
  int cov_straddle = 0;
  int cov_split_pair = 0;
  int cov_full[ENGINES];
  int cov_both_held = 0;
  int cov_kill_queue[ENGINES];
  int cov_kill_older = 0;
  int cov_kill_newer = 0;
  int perf_straddle = 0;
  int wgt_bursts_max = 0;
  int bias_bursts_max = 0;
  int bias_beats_max = 0;
  int engine_groups[ENGINES];
  int engine_last_rows[ENGINES];
  int shape_ok[SH_BIAS+1];

  // A queue counts as full when it has no room for a pair
  function automatic bit queue_full(input int e);
    case (e)
      0: return 32'(u_dut.g_queue[0].u_group_queue.stored_total) + 2 > GROUP_QUEUE_DEPTH;
      default: return 32'(u_dut.g_queue[1].u_group_queue.stored_total) + 2 > GROUP_QUEUE_DEPTH;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_unpack.pair && u_dut.u_unpack.straddle) begin
        cov_straddle++;
        if (perf_step >= 0) perf_straddle++;
      end
      // Weight bursts in flight as the memory model counts them, from request to last beat
      if (u_wgt_mem.outstanding() > WGT_MAX_BURSTS) begin
        fail($sformatf("%0d weight bursts in flight", u_wgt_mem.outstanding()));
      end
      if (u_wgt_mem.outstanding() > wgt_bursts_max) wgt_bursts_max = u_wgt_mem.outstanding();
      if (u_bias_mem.outstanding() > BIAS_MAX_BURSTS) begin
        fail($sformatf("%0d bias bursts in flight", u_bias_mem.outstanding()));
      end
      if (u_bias_mem.outstanding() > bias_bursts_max) bias_bursts_max = u_bias_mem.outstanding();
      if (queue_full(0) && queue_full(1) && u_dut.u_unpack.chk_live[0] &&
          !u_dut.u_unpack.room_ok) begin
        cov_both_held++;
      end

      // Groups of the killed entry in each queue at the kill, and of the other entry
      // behind or ahead of them
      if (step.kill_valid) begin
        for (int i = 0; i < 2; i++) begin
          if (u_dut.valid[i] && u_dut.entry_tag[i] == step.kill_tag) begin
            bit both;
            both = 1'b1;
            for (int e = 0; e < ENGINES; e++) begin
              if (u_dut.queue_holds[e][i]) cov_kill_queue[e]++;
              both = both && u_dut.queue_holds[e][i] && u_dut.queue_holds[e][1-i];
            end
            if (both && (i == int'(u_dut.head))) cov_kill_older++;
            if (both && (i != int'(u_dut.head))) cov_kill_newer++;
          end
        end
      end
      if (u_dut.queue_push[0][0] && u_dut.queue_push[1][0]) cov_split_pair++;
      if (32'(u_dut.g_queue[0].u_group_queue.stored_total) + 2 > GROUP_QUEUE_DEPTH) cov_full[0]++;
      if (32'(u_dut.g_queue[1].u_group_queue.stored_total) + 2 > GROUP_QUEUE_DEPTH) cov_full[1]++;
    end
  end

  // The bias issuer counts as held at its limit when BIAS_MAX_BURSTS are in flight, no
  // request is presented and a clean step still owes a burst that has buffer room for
  // certain. The decoder holds at most the bias beats asked for by the steps in flight,
  // the beats still owed to steps already reported and two beats behind its port register.
  int bias_held_run = 0;
  int cov_bias_held = 0;

  // Size of the bias burst the issuer must hold, 0 if none or if room is not certain
  function automatic int bias_held_burst();
    int used = 2;
    int burst = 0;
    bit live[int];
    foreach (order[i]) begin
      int sid = order[i];
      if (st_fault[sid] != E_NONE || st_kill_at[sid] >= 0 || st_kill_cycle[sid] >= 0) return 0;
      live[sid] = 1'b1;
      for (int area = 2; area < 4; area++) begin
        used += st_asked[sid][area];
        if (burst == 0 && st_asked[sid][area] < st_beats[sid][area]) begin
          burst = burst_at(sid, area, st_asked[sid][area], BIAS_MAX_BEATS);
        end
      end
    end
    for (int i = 0; i < u_bias_mem.outstanding(); i++) begin
      if (!live.exists(step_of(u_bias_mem.pending[i].addr))) begin
        used += u_bias_mem.pending[i].beats;
      end
    end
    return (used + burst <= BBUF_BEATS) ? burst : 0;
  endfunction

  // With room and a burst owed the issuer presents it within four cycles, even at a new
  // step, so eight cycles without one can only be the limit
  always @(posedge clk) begin
    if (rst_n && u_bias_mem.outstanding() == BIAS_MAX_BURSTS && !bias_rd.req_valid &&
        bias_held_burst() != 0) begin
      bias_held_run++;
      if (bias_held_run == 8) cov_bias_held++;
    end else begin
      bias_held_run = 0;
    end
  end

  // Monitors
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_monitor
    always @(posedge clk) begin
      if (rst_n && grp[e].valid && grp[e].ready) begin
        check_group(e, grp[e].group);
        if (perf_step >= 0 && tag_step[grp[e].group.tag] == perf_step) begin
          if (perf_groups[e] == 0) perf_first[e] = cycle;
          perf_last[e] = cycle;
          perf_groups[e]++;
        end
      end
      grp[e].ready <= ($urandom_range(0, 99) < ready_pct[e]);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (wgt_rd.req_valid && wgt_rd.req_ready) check_request(wgt_rd.req, 1'b0);
      if (bias_rd.req_valid && bias_rd.req_ready) check_request(bias_rd.req, 1'b1);
      if (step.done_valid) check_done(step.done_tag, step.done_status);
    end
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
          st_kill_cycle[sid] = cycle;
          break;
        end
      end
    end
  end

  // Scheduler side: a command whenever the unit has room
  task automatic issue_step(input int sid, input int gap = 30);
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
    repeat ($urandom_range(0, gap)) @(negedge clk);
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while (order.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (order.size() != 0) fail($sformatf("%0d steps not reported", order.size()));
  endtask

  // One measured step alone with a zero-latency memory and both engines always ready.
  // Bubbles are cycles between an engine's first and last group without a group.
  task automatic measure(input int sid, input real min_rate);
    longint first, last;
    int total, bubbles;
    real rate;
    ready_pct = '{100, 100};
    u_wgt_mem.gap_pct = 0;
    u_wgt_mem.ready_pct = 100;
    u_wgt_mem.min_latency = 0;
    u_wgt_mem.max_latency = 0;
    u_bias_mem.gap_pct = 0;
    u_bias_mem.ready_pct = 100;
    u_bias_mem.min_latency = 0;
    u_bias_mem.max_latency = 0;
    perf_groups = '{0, 0};
    perf_straddle = 0;
    repeat (2) @(negedge clk);
    perf_step = sid;
    issue_step(sid, 0);
    drain(400000);
    perf_step = -1;
    first = (perf_first[0] < perf_first[1]) ? perf_first[0] : perf_first[1];
    last = (perf_last[0] > perf_last[1]) ? perf_last[0] : perf_last[1];
    total = perf_groups[0] + perf_groups[1];
    rate = real'(total) / real'(last - first + 1);
    bubbles = 0;
    for (int e = 0; e < ENGINES; e++) begin
      bubbles += int'(perf_last[e] - perf_first[e] + 1) - perf_groups[e];
    end
    $display(
        "%s: %s step, %0d groups in %0d cycles, %.3f groups per cycle, %0d bubbles, %0d pairs across two beats",
        NAME, st_shape[sid].name(), total, last - first + 1, rate, bubbles, perf_straddle);
    // With an odd number of INT4 groups a beat, every other beat starts with the second
    // group of a pair, so the rate holds only if those pairs go at full speed
    if (st_cmd[sid].gate_fmt == WF_INT4 && W4_GROUPS_PER_BEAT % 2 == 1 && perf_straddle == 0) begin
      fail($sformatf("%s step: no pair across two beats", st_shape[sid].name()));
    end
    if (st_cmd[sid].gate_fmt == WF_INT4 && W4_GROUPS_PER_BEAT % 2 == 0) begin
      $display("%s: %s step: pairs across two beats not measured at rate, %0d INT4 groups a beat",
               NAME, st_shape[sid].name(), W4_GROUPS_PER_BEAT);
    end
    if (total != st_count[sid]) fail($sformatf("%s step incomplete", st_shape[sid].name()));
    if (bubbles != 0) fail($sformatf("%s step: an engine starved", st_shape[sid].name()));
    if (rate < min_rate) begin
      fail($sformatf("%s step: %.3f groups per cycle, below %.2f", st_shape[sid].name(), rate,
                     min_rate));
    end
    u_wgt_mem.min_latency = 4;
    u_wgt_mem.max_latency = 80;
    u_bias_mem.min_latency = 4;
    u_bias_mem.max_latency = 40;
  endtask

  // Both engines stopped until both group queues are full and the decoder is held. The
  // decoder stops at the first full queue, so the engine of that queue takes a pair at a
  // time until the decoder has moved on and filled the other queue too.
  task automatic hold_until_full(input string what);
    int waited = 0;
    int held_before = cov_both_held;
    int settled = 0;
    ready_pct = '{0, 0};
    while (cov_both_held == held_before && waited < 40000) begin
      @(negedge clk);
      waited++;
      if (u_dut.u_unpack.chk_live[0] && !u_dut.u_unpack.room_ok) settled++;
      else settled = 0;
      if (settled == 8) begin
        int full_queue;
        int taken;
        full_queue = queue_full(0) ? 0 : 1;
        taken = engine_groups[full_queue];
        ready_pct[full_queue] = 100;
        while (engine_groups[full_queue] < taken + 2) @(negedge clk);
        ready_pct[full_queue] = 0;
        settled = 0;
      end
    end
    if (cov_both_held == held_before) fail($sformatf("%s: group queues never both full", what));
    repeat (20) @(negedge clk);
  endtask

  // Kill one of two queued steps while both queues hold its groups, then let the engines
  // run. The other step must come out whole, and nothing of the killed one after the kill.
  task automatic kill_held(input string what, input int first_sid, input int second_sid,
                           input bit kill_second);
    int victim = kill_second ? second_sid : first_sid;
    int other = kill_second ? first_sid : second_sid;
    ready_pct = '{0, 0};
    repeat (2) @(negedge clk);
    issue_step(first_sid, 0);
    issue_step(second_sid, 0);
    hold_until_full(what);
    st_fault[victim] = E_KILL;
    st_kill_at[victim] = 0;
    repeat (20) @(negedge clk);
    ready_pct = '{100, 100};
    drain(400000);
    if (!st_reported[victim] || st_status[victim] != ST_ABORTED) begin
      fail($sformatf("%s: killed step %0d reported %0d, %s", what, victim, st_reported[victim],
                     st_status[victim].name()));
    end
    if (!st_reported[other] || st_status[other] != ST_OK || st_got[other] != st_count[other]) begin
      fail($sformatf("%s: step %0d beside the killed one: %s with %0d of %0d groups", what, other,
                     st_status[other].name(), st_got[other], st_count[other]));
    end
    $display("%s: step %0d killed with both queues full, step %0d whole (%0d groups)", NAME,
             victim, other, st_got[other]);
  endtask

  fault_e plan[$];
  shape_e directed[] = '{
      SH_ODD_LSTM,
      SH_ONE_CELL,
      SH_ONE_GRU,
      SH_PROJ_ONE,
      SH_FC_ONE,
      SH_FC_THREE,
      SH_GRU_ODD,
      SH_GRU_ODD
  };

  initial begin
    int steps;
    int first_directed, stall_step, kill_step, perf8_step, perf4_step, dense_step;
    int held_step, bias_step;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    steps = 48;
    void'($value$plusargs("steps=%d", steps));
    for (int t = 0; t < STEP_TAGS; t++) tag_step[t] = -1;
    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;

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
      build_step(steps_built, plan[i]);
      steps_built++;
    end
    for (int page = 0; page < PAGE_STEPS; page++) begin
      build_step(steps_built, E_NONE, SH_RANDOM, page);
      steps_built++;
    end
    first_directed = steps_built;
    foreach (directed[i]) begin
      build_step(steps_built, E_NONE, directed[i]);
      steps_built++;
    end
    stall_step = steps_built;
    build_step(steps_built, E_NONE, SH_LONG);
    steps_built++;
    kill_step = steps_built;
    build_step(steps_built, E_NONE, SH_LONG);
    steps_built++;
    perf8_step = steps_built;
    build_step(steps_built, E_NONE, SH_PERF8);
    steps_built++;
    perf4_step = steps_built;
    build_step(steps_built, E_NONE, SH_PERF4);
    steps_built++;
    dense_step = steps_built;
    build_step(steps_built, E_NONE, SH_DENSE4);
    steps_built++;
    // Held kills: a long step killed while it is unpacked with the next one queued, then
    // twice a short step with a long one behind it (the newer killed, then the older), with
    // a lone short step run between the two
    held_step = steps_built;
    build_step(steps_built, E_NONE, SH_LONG);
    build_step(steps_built + 1, E_NONE, SH_ODD_LSTM);
    build_step(steps_built + 2, E_NONE, SH_SHORT);
    build_step(steps_built + 3, E_NONE, SH_LONG);
    build_step(steps_built + 4, E_NONE, SH_SHORT);
    build_step(steps_built + 5, E_NONE, SH_LONG);
    build_step(steps_built + 6, E_NONE, SH_SHORT);
    steps_built += 7;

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
      for (int e = 0; e < ENGINES; e++) st_got_e[sid][e] = 0;
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Random and directed steps, each engine's ready of its own
    for (int sid = 0; sid < stall_step; sid++) begin
      for (int e = 0; e < ENGINES; e++) begin
        case ((sid + 3 * e) % 5)
          0: ready_pct[e] = 100;
          1: ready_pct[e] = 70;
          2: ready_pct[e] = 30;
          3: ready_pct[e] = 5;
          default: ready_pct[e] = 90;
        endcase
      end
      u_wgt_mem.gap_pct = (sid % 3 == 0) ? 0 : 30;
      u_bias_mem.ready_pct = (sid % 5 == 0) ? 100 : 60;
      issue_step(sid);
    end
    drain(400000);

    // Both queues full: engine 1 stops, then is slow while engine 0 runs, then the other
    // way round
    ready_pct = '{100, 0};
    u_wgt_mem.gap_pct = 0;
    issue_step(stall_step, 0);
    repeat (600) @(negedge clk);
    ready_pct = '{100, 10};
    repeat (1500) @(negedge clk);
    ready_pct = '{10, 100};
    repeat (1500) @(negedge clk);
    ready_pct = '{100, 100};
    drain(400000);
    if (cov_full[0] == 0 || cov_full[1] == 0) begin
      fail($sformatf("group queues never full: %0d and %0d cycles", cov_full[0], cov_full[1]));
    end

    // Kill while the engines are at different units: engine 1 stopped, engine 0 ahead
    ready_pct = '{100, 100};
    issue_step(kill_step, 0);
    while (st_got_e[kill_step][1] < 16) @(negedge clk);
    ready_pct = '{100, 0};
    // Engine 0 gets ahead by about a queue of engine 1's groups
    while (st_got_e[kill_step][0] < 16 + GROUP_QUEUE_DEPTH * 3 / 4) @(negedge clk);
    begin
      int unit0, unit1;
      unit0 = int'(dealt[0][st_start_e[kill_step][0]+st_got_e[kill_step][0]-1].row.index);
      unit1 = (st_got_e[kill_step][1] == 0) ? -1 :
          int'(dealt[1][st_start_e[kill_step][1]+st_got_e[kill_step][1]-1].row.index);
      $display("%s: kill with engine 0 at unit %0d and engine 1 at unit %0d", NAME, unit0,
               unit1);
      if (unit0 < unit1 + 4) fail("kill step: the engines are not apart");
    end
    st_fault[kill_step] = E_KILL;
    st_kill_at[kill_step] = 0;
    repeat (20) @(negedge clk);
    ready_pct = '{100, 100};
    drain(400000);
    if (!st_reported[kill_step]) fail("kill step not reported");

    // Kills with both queues full and the decoder held
    kill_held("held kill of a step being unpacked", held_step, held_step + 1, 1'b0);
    kill_held("held kill of the newer step", held_step + 2, held_step + 3, 1'b1);
    issue_step(held_step + 6, 0);
    drain(400000);
    kill_held("held kill of the older step", held_step + 4, held_step + 5, 1'b0);

    // Group rates
    measure(perf8_step, 1.95);
    measure(perf4_step, 1.95);
    measure(dense_step, 1.95);

    // Two steps of short bias bursts from a slow memory, so that eight bursts are in
    // flight while two more wait
    bias_step = steps_built;
    build_step(steps_built, E_NONE, SH_BIAS);
    build_step(steps_built + 1, E_NONE, SH_BIAS);
    steps_built += 2;
    begin
      int bias_ready = u_bias_mem.ready_pct;
      int bias_gap = u_bias_mem.gap_pct;
      int bias_min_latency = u_bias_mem.min_latency;
      int bias_max_latency = u_bias_mem.max_latency;
      ready_pct = '{100, 100};
      u_bias_mem.ready_pct = 100;
      u_bias_mem.gap_pct = 0;
      u_bias_mem.min_latency = 100;
      u_bias_mem.max_latency = 120;
      issue_step(bias_step, 0);
      issue_step(bias_step + 1, 0);
      drain(400000);
      u_bias_mem.ready_pct = bias_ready;
      u_bias_mem.gap_pct = bias_gap;
      u_bias_mem.min_latency = bias_min_latency;
      u_bias_mem.max_latency = bias_max_latency;
    end
    repeat (200) @(posedge clk);

    if (u_wgt_mem.outstanding() != 0 || u_bias_mem.outstanding() != 0) begin
      fail("DMA requests still outstanding at the end");
    end
    if (grp[0].valid || grp[1].valid || wgt_rd.req_valid || bias_rd.req_valid) begin
      fail("decoder not idle at the end");
    end
    for (int f = 1; f < 8; f++) begin
      if (fault_hits[f] == 0) fail($sformatf("fault %s never seen", fault_e'(f)));
    end
    if (page_requests == 0) fail("no weight request of a page step started past its first page");
    if (cut_requests[0] == 0 || cut_requests[1] == 0) begin
      fail($sformatf("requests cut at a page end: %0d weight, %0d bias", cut_requests[0],
                     cut_requests[1]));
    end
    if (one_engine_steps == 0) fail("no step with a single unit passed");
    if (format_fault_engine[0] == 0 || format_fault_engine[1] == 0) begin
      fail($sformatf("format faults in units of engine 0 %0d, engine 1 %0d",
                     format_fault_engine[0], format_fault_engine[1]));
    end
    if (cov_straddle == 0) fail("no INT4 pair across two beats");
    if (cov_split_pair == 0) fail("no pair dealt to both engines");
    if (cov_both_held == 0) fail("never both queues full with the decoder held");
    if (wgt_bursts_max != WGT_MAX_BURSTS || bias_beats_max != BIAS_MAX_BEATS) begin
      fail($sformatf("burst limits not reached: %0d weight bursts in flight, bias bursts of %0d",
                     wgt_bursts_max, bias_beats_max));
    end
    if (bias_bursts_max != BIAS_MAX_BURSTS) begin
      fail($sformatf("bias burst limit not reached: at most %0d of %0d in flight",
                     bias_bursts_max, BIAS_MAX_BURSTS));
    end
    if (cov_bias_held == 0) begin
      fail($sformatf("no bias request held with %0d bursts in flight", BIAS_MAX_BURSTS));
    end
    if (shape_ok[SH_BIAS] < 2) fail("steps of short bias bursts did not pass");
    if (cov_kill_queue[0] == 0 || cov_kill_queue[1] == 0) begin
      fail("no kill while both queues held groups of the step");
    end
    if (cov_kill_older == 0 || cov_kill_newer == 0) begin
      fail("no kill of the older and of the newer step while both were in both queues");
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_groups[e] == 0 || engine_last_rows[e] == 0) begin
        fail($sformatf("engine %0d: %0d groups, %0d last rows", e, engine_groups[e],
                       engine_last_rows[e]));
      end
    end
    foreach (directed[i]) begin
      if (shape_ok[directed[i]] == 0) fail($sformatf("no %s step passed", directed[i].name()));
    end
    if (shape_ok[SH_SHORT] < 2) fail("short steps beside a held kill did not pass");
    $display("%s: format faults found in units of engine 0 %0d, engine 1 %0d", NAME,
             format_fault_engine[0], format_fault_engine[1]);
    $display("%s: at most %0d weight and %0d bias bursts in flight, bias bursts of up to %0d beats",
             NAME, wgt_bursts_max, bias_bursts_max, bias_beats_max);
    $display("%s: bias requests held %0d times with %0d bursts in flight", NAME, cov_bias_held,
             BIAS_MAX_BURSTS);
    $display("%s: groups per engine %0d and %0d, last rows %0d and %0d", NAME, engine_groups[0],
             engine_groups[1], engine_last_rows[0], engine_last_rows[1]);
    $display(
        "%s: both queues full with the decoder held %0d cycles; kills with groups in queue 0 %0d, queue 1 %0d; of the older step with the newer behind %0d, of the newer %0d",
        NAME, cov_both_held, cov_kill_queue[0], cov_kill_queue[1], cov_kill_older,
        cov_kill_newer);
    $display("%s: steps passed: odd LSTM %0d, one cell %0d, one GRU cell %0d, projection of one row %0d, FC of one row %0d, FC of three rows %0d, GRU of three-group rows %0d",
             NAME, shape_ok[SH_ODD_LSTM], shape_ok[SH_ONE_CELL], shape_ok[SH_ONE_GRU],
             shape_ok[SH_PROJ_ONE], shape_ok[SH_FC_ONE], shape_ok[SH_FC_THREE],
             shape_ok[SH_GRU_ODD]);
    $display("%s: %0d weight requests of page steps past their first page", NAME, page_requests);
    $display("%s: requests cut at a page end: %0d weight, %0d bias", NAME, cut_requests[0],
             cut_requests[1]);
    $display("%s: %0d pairs across two beats, %0d pairs split between the engines", NAME,
             cov_straddle, cov_split_pair);
    $display("%s: %0d steps, %0d groups checked, %0d cycles, LANES %0d", NAME, steps_checked,
             groups_checked, cycle, LANES);
    if (errors != 0) $fatal(1, "FAIL %s with %0d errors", NAME, errors);
    $display("PASS %s", NAME);
    $finish;
  end

  // Watchdog
  initial begin
    #40000000;
    $fatal(1, "FAIL %s watchdog", NAME);
  end

endmodule
