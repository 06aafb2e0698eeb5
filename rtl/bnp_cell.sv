// Cell update. We keep i, f and g (or the GRU z) of the current cell as their rows
// arrive, and when the cell's last gate row comes in we join each of its chunks with
// the previous cell value from the state manager and send it down one fixed-length
// pipeline: the new cell value, tanh of it, h and its output requantization.
// Projection and FC rows take the same pipeline as 1.0 times their value, so every
// column is finished in row order. Columns are assembled in two buffers, and a full
// pair stalls the pipeline through a registered enable. The unit is the cell update of
// row engine ENGINE, so it sees only that engine's cells and rows, and a step in which
// the engine has no unit is reported done at once.
module bnp_cell
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic              clk,
    input logic              rst_n,
          bnp_step_if.unit   step,
          bnp_gate_if.sink   gate,
          bnp_cstate_if.sink cstate,
          bnp_col_if.source  col,
          bnp_mwr_if.source  mwr
);

  localparam int RQ_LATENCY = bnp_act_pkg::RQ_LATENCY;
  localparam int FN_LATENCY = bnp_act_pkg::FN_LATENCY;
  localparam int ST_PROD = 1;
  localparam int ST_SUM = ST_PROD + 1;
  localparam int ST_ROUND = ST_SUM + 1;
  localparam int ST_CELL = ST_ROUND + 1;
  localparam int ST_TANH_IN = ST_CELL + 1;
  localparam int ST_TANH = ST_TANH_IN + FN_LATENCY;
  localparam int ST_OPROD = ST_TANH + 1;
  localparam int ST_HQ = ST_OPROD + 1;
  localparam int ST_SCALED = ST_HQ + RQ_LATENCY;
  localparam int STAGES = ST_SCALED + 1;
  localparam int PROD_W = 2 * CELL_W;
  localparam int SUM_W = PROD_W + 3;
  localparam int C_SHIFT = 17;
  localparam int Q_W = SUM_W - C_SHIFT;
  localparam int H_SHIFT = ACT_OUT_FRAC;
  localparam int HQ_W = PROD_W - H_SHIFT;
  localparam logic [CHUNK_W-1:0] LAST_CHUNK = CHUNK_W'(ACT_CHUNKS - 1);
  localparam logic signed [CELL_W-1:0] CELL_MAX = (1 <<< (CELL_W - 1)) - 1;
  localparam logic signed [CELL_W-1:0] CELL_MIN = -CELL_MAX - 1;
  localparam logic signed [ACT_IN_W-1:0] ACT_MAX = (1 <<< (ACT_IN_W - 1)) - 1;
  localparam logic signed [W8_W-1:0] INT8_MAX = (1 <<< (W8_W - 1)) - 1;

  typedef struct packed {
    layer_type_e ltype;
    logic proj_rows;
    logic empty;
    logic [SHIFT_W-1:0] out_shift;
    logic [MULT_W-1:0] out_mult;
  } cell_params_t;

  typedef enum logic [1:0] {
    IN_DROP,
    IN_GATHER,
    IN_FINAL,
    IN_LINEAR
  } intake_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [ROW_W-1:0] col;
    logic [CHUNK_W-1:0] chunk;
    logic from_hq;
    logic wr_h;
    logic wr_out;
    logic wr_c;
    logic last;
    logic ends_step;
    logic to_mwr;
  } item_t;

  typedef struct packed {
    logic full;
    logic [TAG_W-1:0] tag;
    logic [ROW_W-1:0] col;
    logic wr_h;
    logic wr_out;
    logic wr_c;
    logic last;
    logic to_mwr;
    logic mwr_last;
  } column_t;

  typedef struct packed {
    row_meta_t meta;
    logic [CHUNK_W-1:0] chunk;
    logic [ACT_LANES-1:0][ACT_OUT_W-1:0] value;
  } gate_entry_t;

  typedef struct packed {
    logic [COL_W-1:0] cell_index;
    logic [CHUNK_W-1:0] chunk;
    logic [ACT_LANES-1:0][CELL_W-1:0] value;
  } cstate_entry_t;

  logic enable_q;

  // Command queue. A step finishes the cycle after its last column leaves, and a
  // killed step has nothing left inside, so it is reported at once. So is a step in
  // which this engine has no unit.
  cell_params_t cmd_params;
  logic gate_units;
  logic proj_units;
  logic [1:0] queue_valid;
  logic [1:0][TAG_W-1:0] queue_tag;
  cell_params_t [1:0] queue_params;
  logic [1:0] queue_drop;
  logic [1:0] finish_q;
  logic finish_valid;
  logic [TAG_W-1:0] finish_tag;

  assign gate_units = engine_has_units(
      phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_GATE), ENGINE
  );
  assign proj_units = engine_has_units(
      phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_PROJ), ENGINE
  );

  assign cmd_params.ltype = step.cmd.ltype;
  assign cmd_params.proj_rows = proj_units;
  assign cmd_params.empty = !gate_units && !proj_units;
  assign cmd_params.out_shift = step.cmd.out_rq.shift;
  assign cmd_params.out_mult = step.cmd.out_rq.mult;

  // Queue state the unit does not need is left open
  /* verilator lint_off PINCONNECTEMPTY */
  bnp_step_queue #(
      .payload_t(cell_params_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_params),
      .finish(finish_q),
      .idle(2'b11),
      .error_valid(2'b00),
      .error_status({ST_OK, ST_OK}),
      .head(),
      .push(),
      .push_index(),
      .pop(),
      .entry_valid(queue_valid),
      .entry_tag(queue_tag),
      .entry_payload(queue_params),
      .entry_drop(queue_drop),
      .kill_hit()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_q <= '0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        finish_q[entry] <= queue_valid[entry] && !queue_drop[entry] &&
            (queue_params[entry].empty || (finish_valid && queue_tag[entry] == finish_tag));
      end
    end
  end

  // Input buffers, so that both readies come from registers
  gate_entry_t gate_in;
  gate_entry_t gate_head;
  cstate_entry_t cstate_in;
  // The cell index and chunk of a previous value are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  cstate_entry_t cstate_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic gate_valid;
  logic gate_pop;
  logic [TAG_W-1:0] gate_tag;
  logic cstate_valid;
  logic cstate_pop;
  logic [TAG_W-1:0] cstate_tag;

  assign gate_in.meta = gate.meta;
  assign gate_in.chunk = gate.chunk;
  assign gate_in.value = gate.value;
  assign cstate_in.cell_index = cstate.cell_index;
  assign cstate_in.chunk = cstate.chunk;
  assign cstate_in.value = cstate.value;

  bnp_cell_skid #(
      .T(gate_entry_t)
  ) u_gate_skid (
      .clk(clk),
      .rst_n(rst_n),
      .kill_valid(step.kill_valid),
      .kill_tag(step.kill_tag),
      .in_valid(gate.valid),
      .in_ready(gate.ready),
      .in_tag(gate.meta.tag),
      .in_data(gate_in),
      .out_valid(gate_valid),
      .out_tag(gate_tag),
      .out_data(gate_head),
      .out_pop(gate_pop)
  );

  bnp_cell_skid #(
      .T(cstate_entry_t)
  ) u_cstate_skid (
      .clk(clk),
      .rst_n(rst_n),
      .kill_valid(step.kill_valid),
      .kill_tag(step.kill_tag),
      .in_valid(cstate.valid),
      .in_ready(cstate.ready),
      .in_tag(cstate.tag),
      .in_data(cstate_in),
      .out_valid(cstate_valid),
      .out_tag(cstate_tag),
      .out_data(cstate_head),
      .out_pop(cstate_pop)
  );

  // Tag lookups
  function automatic logic tag_live(input logic [TAG_W-1:0] tag);
    return (queue_valid[0] && !queue_drop[0] && queue_tag[0] == tag) ||
        (queue_valid[1] && !queue_drop[1] && queue_tag[1] == tag);
  endfunction

  logic gate_live;
  logic cstate_live;
  logic gate_first;
  layer_type_e gate_ltype;
  logic gate_proj_rows;

  assign gate_live = tag_live(gate_tag) && !(step.kill_valid && step.kill_tag == gate_tag);
  assign cstate_live = tag_live(cstate_tag) && !(step.kill_valid && step.kill_tag == cstate_tag);
  assign gate_first = queue_valid[0] && !queue_drop[0] && queue_tag[0] == gate_tag;
  assign gate_ltype = gate_first ? queue_params[0].ltype : queue_params[1].ltype;
  assign gate_proj_rows = gate_first ? queue_params[0].proj_rows : queue_params[1].proj_rows;

  // Intake
  intake_e intake;
  logic cstate_match;
  logic take;
  logic is_gru;
  logic is_plstm;

  assign is_gru   = gate_ltype == LT_GRU;
  assign is_plstm = gate_ltype == LT_PLSTM;

  always_comb begin
    if (!gate_live) begin
      intake = IN_DROP;
    end else if (gate_head.meta.kind != RK_GATE) begin
      intake = IN_LINEAR;
    end else if (is_gru && gate_head.meta.gate == GATE_N) begin
      intake = IN_FINAL;
    end else if (is_gru) begin
      intake = gate_head.meta.gate == GATE_R ? IN_DROP : IN_GATHER;
    end else begin
      intake = gate_head.meta.gate == GATE_O ? IN_FINAL : IN_GATHER;
    end
  end

  assign cstate_match = cstate_valid && cstate_live && cstate_tag == gate_tag;
  assign take = gate_valid && enable_q &&
      (intake == IN_LINEAR || (intake == IN_FINAL && cstate_match));
  assign gate_pop = take || (gate_valid && (intake == IN_DROP || intake == IN_GATHER));
  assign cstate_pop = (take && intake == IN_FINAL) || (cstate_valid && !cstate_live);

  // Gathered gates: a = i (GRU 1 - z), b = f (GRU z), g = g
  logic [ACT_CHUNKS-1:0][ACT_LANES-1:0][ACT_OUT_W-1:0] slot_a;
  logic [ACT_CHUNKS-1:0][ACT_LANES-1:0][ACT_OUT_W-1:0] slot_b;
  logic [ACT_CHUNKS-1:0][ACT_LANES-1:0][ACT_OUT_W-1:0] slot_g;

  always_ff @(posedge clk) begin
    if (gate_valid && intake == IN_GATHER) begin
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        if (is_gru) begin
          slot_b[gate_head.chunk][lane] <= gate_head.value[lane];
          slot_a[gate_head.chunk][lane] <= ACT_OUT_W'(ACT_ONE) - gate_head.value[lane];
        end else if (gate_head.meta.gate == GATE_I) begin
          slot_a[gate_head.chunk][lane] <= gate_head.value[lane];
        end else if (gate_head.meta.gate == GATE_F) begin
          slot_b[gate_head.chunk][lane] <= gate_head.value[lane];
        end else begin
          slot_g[gate_head.chunk][lane] <= gate_head.value[lane];
        end
      end
    end
  end

  // Item pipeline
  item_t take_item;
  logic [STAGES-1:0] item_valid_q;
  logic [STAGES-1:0] item_valid_next;
  item_t [STAGES-1:0] item_q;
  item_t [STAGES-1:0] item_next;

  always_comb begin
    take_item = '0;
    take_item.tag = gate_tag;
    take_item.col = gate_head.meta.index;
    take_item.chunk = gate_head.chunk;
    take_item.last = gate_head.meta.last;
    take_item.ends_step = gate_head.meta.last &&
        (gate_head.meta.kind == RK_PROJ || !gate_proj_rows);
    if (intake == IN_LINEAR) begin
      take_item.wr_out = 1'b1;
      take_item.wr_h   = gate_head.meta.kind == RK_PROJ;
    end else if (is_plstm) begin
      take_item.from_hq = 1'b1;
      take_item.wr_c = 1'b1;
      take_item.to_mwr = 1'b1;
    end else begin
      take_item.from_hq = !is_gru;
      take_item.wr_h = 1'b1;
      take_item.wr_out = 1'b1;
      take_item.wr_c = 1'b1;
    end
  end

  always_comb begin
    item_valid_next = item_valid_q;
    item_next = item_q;
    if (enable_q) begin
      item_valid_next[0] = take;
      item_next[0] = take_item;
      for (int stage = 1; stage < STAGES; stage++) begin
        item_valid_next[stage] = item_valid_q[stage-1];
        item_next[stage] = item_q[stage-1];
      end
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      if (step.kill_valid && item_next[stage].tag == step.kill_tag) begin
        item_valid_next[stage] = 1'b0;
      end
    end
  end

  // Only the valid bits are reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= item_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (enable_q) begin
      item_q <= item_next;
    end
  end

  // Output requantization pair, looked up by tag a stage ahead. Linear rows are the
  // only ones that write no cell record, and they pass as 1.0.
  logic out_first;
  logic [MULT_W-1:0] out_mult_q;
  logic [SHIFT_W-1:0] out_shift_q;

  assign out_first = queue_valid[0] && !queue_drop[0] && queue_tag[0] == item_q[ST_HQ-1].tag;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (item_q[ST_HQ-1].wr_c) begin
        out_mult_q  <= out_first ? queue_params[0].out_mult : queue_params[1].out_mult;
        out_shift_q <= out_first ? queue_params[0].out_shift : queue_params[1].out_shift;
      end else begin
        out_mult_q  <= MULT_W'(1);
        out_shift_q <= '0;
      end
    end
  end

  // Column buffers
  column_t [1:0] column_q;
  column_t [1:0] column_next;
  logic [1:0][STREAMS-1:0][W8_W-1:0] column_h;
  logic [1:0][STREAMS-1:0][CELL_W-1:0] column_c;
  logic write_sel_q;
  logic write_sel_next;
  logic read_sel_q;
  logic read_sel_next;
  logic [ACT_LANES-1:0][W8_W-1:0] h_out;
  logic [ACT_LANES-1:0][CELL_W-1:0] c_out;
  logic column_write;
  logic column_done;
  logic column_send;
  logic mwr_valid_q;
  logic mwr_sel_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACT_LANES-1:0] hq_fits;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes
  for (genvar lane = 0; lane < ACT_LANES; lane++) begin : g_lane
    logic signed [CELL_W-1:0] left_0;
    logic signed [CELL_W-1:0] right_0;
    logic signed [CELL_W-1:0] scale_0;
    logic signed [CELL_W-1:0] term_0;
    logic signed [CELL_W-1:0] out_gate_delay[ST_TANH+1];
    logic signed [PROD_W-1:0] left_1;
    logic signed [PROD_W-1:0] right_1;
    logic signed [SUM_W-1:0] sum_2;
    logic signed [CELL_W-1:0] quotient_3;
    logic round_up_3;
    logic high_3;
    logic low_3;
    logic signed [CELL_W-1:0] cell_delay[ST_CELL:ST_SCALED];
    logic signed [ACT_IN_W-1:0] tanh_in_5;
    logic signed [ACT_OUT_W-1:0] tanh_out;
    logic signed [PROD_W-1:0] hm_11;
    logic signed [HQ_W-1:0] hq_12;
    logic signed [ACT_OUT_W-1:0] scale_in;
    logic signed [MID_W-1:0] scaled;
    logic signed [SUM_W-1:0] sum;
    logic signed [Q_W-1:0] quotient;
    logic signed [HQ_W-1:0] hq_quotient;

    // Operands: c = 8 * b * prev + a * g, or 1.0 * value for linear rows
    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (intake == IN_LINEAR) begin
          left_0  <= CELL_W'(ACT_ONE);
          right_0 <= gate_head.value[lane];
          scale_0 <= '0;
          term_0  <= '0;
        end else begin
          left_0  <= slot_b[gate_head.chunk][lane];
          right_0 <= cstate_head.value[lane];
          scale_0 <= slot_a[gate_head.chunk][lane];
          term_0  <= is_gru ? gate_head.value[lane] : slot_g[gate_head.chunk][lane];
        end
        out_gate_delay[0] <= gate_head.value[lane];
        for (int stage = 1; stage <= ST_TANH; stage++) begin
          out_gate_delay[stage] <= out_gate_delay[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enable_q) begin
        left_1  <= left_0 * right_0;
        right_1 <= scale_0 * term_0;
      end
    end

    always_ff @(posedge clk) begin
      if (enable_q) begin
        sum_2 <= (SUM_W'(left_1) <<< 3) + SUM_W'(right_1);
      end
    end

    // Round by 2^17 to nearest even and saturate to the cell format
    assign sum = sum_2;
    assign quotient = Q_W'(sum >>> C_SHIFT);

    always_ff @(posedge clk) begin
      if (enable_q) begin
        quotient_3 <= CELL_W'(quotient);
        round_up_3 <= sum[C_SHIFT-1] && ((|sum[C_SHIFT-2:0]) || sum[C_SHIFT]);
        high_3 <= quotient >= Q_W'(CELL_MAX);
        low_3 <= quotient < Q_W'(CELL_MIN);
      end
    end

    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (high_3) begin
          cell_delay[ST_CELL] <= CELL_MAX;
        end else if (low_3) begin
          cell_delay[ST_CELL] <= CELL_MIN;
        end else begin
          cell_delay[ST_CELL] <= quotient_3 + CELL_W'(round_up_3);
        end
        for (int stage = ST_CELL + 1; stage <= ST_SCALED; stage++) begin
          cell_delay[stage] <= cell_delay[stage-1];
        end
      end
    end

    // tanh(satA(2c))
    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (cell_delay[ST_CELL] > CELL_W'(ACT_MAX >>> 1)) begin
          tanh_in_5 <= ACT_MAX;
        end else if (cell_delay[ST_CELL] < -CELL_W'(ACT_MAX >>> 1)) begin
          tanh_in_5 <= -ACT_MAX;
        end else begin
          tanh_in_5 <= ACT_IN_W'(cell_delay[ST_CELL] <<< 1);
        end
      end
    end

    bnp_act_fn u_tanh (
        .clk(clk),
        .enable(enable_q),
        .tanh_sel(1'b1),
        .a(tanh_in_5),
        .y(tanh_out)
    );

    // hq = rq(o * tc, 1, 14)
    always_ff @(posedge clk) begin
      if (enable_q) begin
        hm_11 <= out_gate_delay[ST_TANH] * tanh_out;
      end
    end

    assign hq_quotient = HQ_W'(hm_11 >>> H_SHIFT);

    always_ff @(posedge clk) begin
      if (enable_q) begin
        hq_12 <= hq_quotient + HQ_W'(hm_11[H_SHIFT-1] && ((|hm_11[H_SHIFT-2:0]) || hm_11[H_SHIFT]));
      end
    end

    // h = sat8(rq(hq or c, M_out, S_out)). The o gate is a sigmoid output below 1.0,
    // so hq lies within +-1.0 and its upper bits are copies of the sign.
    assign hq_fits[lane] = hq_12[HQ_W-1:ACT_OUT_W-1] == '0 || &hq_12[HQ_W-1:ACT_OUT_W-1];
    assign scale_in = item_q[ST_HQ].from_hq ? ACT_OUT_W'(hq_12) : cell_delay[ST_HQ];

    bnp_act_rq #(
        .VALUE_W(ACT_OUT_W)
    ) u_rq_out (
        .clk(clk),
        .enable(enable_q),
        .value(scale_in),
        .mult(out_mult_q),
        .shift(out_shift_q),
        .result(scaled)
    );

    assign h_out[lane] = scaled > MID_W'(INT8_MAX) ? INT8_MAX :
        scaled < -MID_W'(INT8_MAX) - 1 ? -INT8_MAX - 1 : W8_W'(scaled);
    assign c_out[lane] = cell_delay[ST_SCALED];
  end

  // Column assembly
  assign column_write = enable_q && item_valid_q[ST_SCALED];
  assign column_done  = column_write && item_q[ST_SCALED].chunk == LAST_CHUNK;
  assign column_send  = col.valid && col.ready;

  always_comb begin
    column_next = column_q;
    write_sel_next = write_sel_q;
    read_sel_next = read_sel_q;

    if (column_write && item_q[ST_SCALED].chunk == '0) begin
      column_next[write_sel_q].tag = item_q[ST_SCALED].tag;
      column_next[write_sel_q].col = item_q[ST_SCALED].col;
      column_next[write_sel_q].wr_h = item_q[ST_SCALED].wr_h;
      column_next[write_sel_q].wr_out = item_q[ST_SCALED].wr_out;
      column_next[write_sel_q].wr_c = item_q[ST_SCALED].wr_c;
      column_next[write_sel_q].last = item_q[ST_SCALED].ends_step;
      column_next[write_sel_q].to_mwr = item_q[ST_SCALED].to_mwr;
      column_next[write_sel_q].mwr_last = item_q[ST_SCALED].last && item_q[ST_SCALED].to_mwr;
    end
    if (column_done) begin
      column_next[write_sel_q].full = 1'b1;
      write_sel_next = !write_sel_q;
    end
    if (column_send) begin
      column_next[read_sel_q].full = 1'b0;
      read_sel_next = !read_sel_q;
    end
    for (int buffer = 0; buffer < 2; buffer++) begin
      if (step.kill_valid && column_next[buffer].tag == step.kill_tag) begin
        column_next[buffer].full = 1'b0;
      end
    end

    // A column killed while waiting leaves the other buffer first in line
    if (!column_next[read_sel_next].full && column_next[!read_sel_next].full) begin
      read_sel_next = !read_sel_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_q <= '0;
      write_sel_q <= 1'b0;
      read_sel_q <= 1'b0;
      enable_q <= 1'b1;
      mwr_valid_q <= 1'b0;
      mwr_sel_q <= 1'b0;
    end else begin
      column_q <= column_next;
      write_sel_q <= write_sel_next;
      read_sel_q <= read_sel_next;
      enable_q <= !column_next[write_sel_next].full;
      mwr_valid_q <= column_done && item_q[ST_SCALED].to_mwr &&
          !(step.kill_valid && step.kill_tag == item_q[ST_SCALED].tag);
      mwr_sel_q <= write_sel_q;
    end
  end

  always_ff @(posedge clk) begin
    if (column_write) begin
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        column_h[write_sel_q][int'(item_q[ST_SCALED].chunk)*ACT_LANES+lane] <= h_out[lane];
        column_c[write_sel_q][int'(item_q[ST_SCALED].chunk)*ACT_LANES+lane] <= c_out[lane];
      end
    end
  end

  assign col.valid = column_q[read_sel_q].full;
  assign col.tag = column_q[read_sel_q].tag;
  assign col.col = column_q[read_sel_q].col;
  assign col.wr_h = column_q[read_sel_q].wr_h;
  assign col.wr_out = column_q[read_sel_q].wr_out;
  assign col.wr_c = column_q[read_sel_q].wr_c;
  assign col.last = column_q[read_sel_q].last;
  assign col.h = column_h[read_sel_q];
  assign col.c = column_c[read_sel_q];

  assign finish_valid = column_send && col.last;
  assign finish_tag = col.tag;

  // m_t leaves the cycle after its column is complete, while the buffer still holds it
  assign mwr.valid = mwr_valid_q;
  assign mwr.tag = column_q[mwr_sel_q].tag;
  assign mwr.col = COL_W'(column_q[mwr_sel_q].col);
  assign mwr.last = column_q[mwr_sel_q].mwr_last;
  assign mwr.data = column_h[mwr_sel_q];

endmodule
