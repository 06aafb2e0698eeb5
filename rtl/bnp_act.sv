// Activation unit. We drain each row from the MAC hold register in chunks of
// ACT_LANES streams and send every chunk down one fixed-length pipeline: the two
// requantizations, the GRU reset-gate scaling, the saturating add, sigmoid or tanh,
// and the output requantization of FC rows. Every row kind takes the same path, so
// chunks leave in the order they entered. A stall from the cell update freezes the
// whole pipeline through a registered enable, and a two-entry buffer at the output
// catches the chunk that was already on its way.
module bnp_act
  import bnp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          bnp_step_if.unit   step,
          bnp_row_if.sink    row,
          bnp_gate_if.source gate
);

  localparam int RQ_LATENCY = 5;
  localparam int FN_LATENCY = 5;
  localparam int ST_PARTS = RQ_LATENCY;
  localparam int ST_GATED = ST_PARTS + RQ_LATENCY;
  localparam int ST_SUM = ST_GATED + 1;
  localparam int ST_CLAMP = ST_SUM + 1;
  localparam int ST_ACT = ST_CLAMP + FN_LATENCY;
  localparam int ST_SCALED = ST_ACT + RQ_LATENCY;
  localparam int ST_OUT = ST_SCALED + 1;
  localparam int STAGES = ST_OUT + 1;
  localparam int FIFO_DEPTH = 2;
  localparam int SUM_W = MID_W + 1;
  localparam int R_W = ACT_OUT_FRAC + 1;
  localparam int R_SHIFT = ACT_OUT_FRAC;
  localparam logic [CHUNK_W-1:0] LAST_CHUNK = CHUNK_W'(ACT_CHUNKS - 1);
  localparam logic signed [ACT_IN_W-1:0] ACT_MAX = (1 <<< (ACT_IN_W - 1)) - 1;
  localparam logic signed [W8_W-1:0] INT8_MAX = (1 <<< (W8_W - 1)) - 1;

  typedef enum logic [1:0] {
    CMD_EMPTY,
    CMD_LIVE,
    CMD_FINISHED,
    CMD_KILLED
  } cmd_state_e;

  typedef struct packed {
    layer_type_e ltype;
    fc_act_e fc_act;
    requant_t [7:0] gate_rq;
    requant_t proj_rq;
    requant_t out_rq;
  } act_params_t;

  typedef struct packed {
    cmd_state_e state;
    logic [TAG_W-1:0] tag;
    act_params_t params;
  } act_cmd_t;

  typedef enum logic [1:0] {
    OUT_GATE,
    OUT_LINEAR,
    OUT_RELU,
    OUT_SCALED
  } out_kind_e;

  typedef struct packed {
    logic valid;
    row_meta_t meta;
    logic [CHUNK_W-1:0] chunk;
    logic ends_step;
    logic gru_r;
    logic gru_n;
    logic tanh_sel;
    out_kind_e out_kind;
    logic [MULT_W-1:0] out_mult;
    logic [SHIFT_W-1:0] out_shift;
  } item_t;

  logic enable_q;

  // Command queue
  act_cmd_t [1:0] queue_q;
  act_cmd_t [1:0] queue_event;
  act_cmd_t [1:0] queue_next;
  logic finish_valid;
  logic [TAG_W-1:0] finish_tag;
  logic report;

  assign step.cmd_ready = queue_q[1].state == CMD_EMPTY;
  assign report = queue_q[0].state == CMD_FINISHED || queue_q[0].state == CMD_KILLED;

  always_comb begin
    queue_event = queue_q;
    for (int entry = 0; entry < 2; entry++) begin
      if (step.kill_valid && queue_q[entry].tag == step.kill_tag &&
          (queue_q[entry].state == CMD_LIVE || queue_q[entry].state == CMD_FINISHED)) begin
        queue_event[entry].state = CMD_KILLED;
      end else if (finish_valid && queue_q[entry].tag == finish_tag &&
                   queue_q[entry].state == CMD_LIVE) begin
        queue_event[entry].state = CMD_FINISHED;
      end
    end

    queue_next = queue_event;
    if (report) begin
      queue_next[0] = queue_event[1];
      queue_next[1].state = CMD_EMPTY;
    end

    if (step.cmd_valid) begin
      if (queue_next[0].state == CMD_EMPTY) begin
        queue_next[0].state = CMD_LIVE;
        queue_next[0].tag = step.cmd.tag;
        queue_next[0].params.ltype = step.cmd.ltype;
        queue_next[0].params.fc_act = step.cmd.fc_act;
        queue_next[0].params.gate_rq = step.cmd.gate_rq;
        queue_next[0].params.proj_rq = step.cmd.proj_rq;
        queue_next[0].params.out_rq = step.cmd.out_rq;
      end else begin
        queue_next[1].state = CMD_LIVE;
        queue_next[1].tag = step.cmd.tag;
        queue_next[1].params.ltype = step.cmd.ltype;
        queue_next[1].params.fc_act = step.cmd.fc_act;
        queue_next[1].params.gate_rq = step.cmd.gate_rq;
        queue_next[1].params.proj_rq = step.cmd.proj_rq;
        queue_next[1].params.out_rq = step.cmd.out_rq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_q <= '0;
      step.done_valid <= 1'b0;
      step.done_tag <= '0;
      step.done_status <= ST_OK;
    end else begin
      queue_q <= queue_next;
      step.done_valid <= report;
      step.done_tag <= queue_q[0].tag;
      step.done_status <= queue_event[0].state == CMD_KILLED ? ST_ABORTED : ST_OK;
    end
  end

  // Row lookup
  logic match_head;
  logic match_next;
  logic row_live;
  act_params_t row_cmd;

  assign match_head = queue_q[0].state == CMD_LIVE && queue_q[0].tag == row.meta.tag;
  assign match_next = queue_q[1].state == CMD_LIVE && queue_q[1].tag == row.meta.tag;
  assign row_live = (match_head || match_next) &&
      !(step.kill_valid && step.kill_tag == row.meta.tag);
  assign row_cmd = match_head ? queue_q[0].params : queue_q[1].params;

  // Row parameters
  item_t row_item;
  logic [MULT_W-1:0] x_mult;
  logic [SHIFT_W-1:0] x_shift;
  logic [MULT_W-1:0] h_mult;
  logic [SHIFT_W-1:0] h_shift;

  always_comb begin
    row_item = '0;
    row_item.meta = row.meta;
    row_item.ends_step = row.meta.last && (row_cmd.ltype != LT_PLSTM || row.meta.kind == RK_PROJ);
    row_item.out_mult = MULT_W'(1);
    row_item.out_shift = '0;
    x_mult = row_cmd.proj_rq.mult;
    x_shift = row_cmd.proj_rq.shift;
    h_mult = '0;
    h_shift = '0;
    unique case (row.meta.kind)
      RK_GATE: begin
        x_mult = row_cmd.gate_rq[{row.meta.gate, PART_X}].mult;
        x_shift = row_cmd.gate_rq[{row.meta.gate, PART_X}].shift;
        h_mult = row_cmd.gate_rq[{row.meta.gate, PART_H}].mult;
        h_shift = row_cmd.gate_rq[{row.meta.gate, PART_H}].shift;
        row_item.out_kind = OUT_GATE;
        if (row_cmd.ltype == LT_GRU) begin
          row_item.gru_r = row.meta.gate == GATE_R;
          row_item.gru_n = row.meta.gate == GATE_N;
          row_item.tanh_sel = row.meta.gate == GATE_N;
        end else begin
          row_item.tanh_sel = row.meta.gate == GATE_G;
        end
      end
      RK_PROJ: begin
        row_item.out_kind = OUT_LINEAR;
      end
      default: begin
        x_mult  = row_cmd.gate_rq[0].mult;
        x_shift = row_cmd.gate_rq[0].shift;
        unique case (row_cmd.fc_act)
          FA_NONE: row_item.out_kind = OUT_LINEAR;
          FA_RELU: row_item.out_kind = OUT_RELU;
          default: begin
            row_item.out_kind  = OUT_SCALED;
            row_item.tanh_sel  = row_cmd.fc_act == FA_TANH;
            row_item.out_mult  = row_cmd.out_rq.mult;
            row_item.out_shift = row_cmd.out_rq.shift;
          end
        endcase
      end
    endcase
  end

  // Issue, one chunk per cycle. The n row of a GRU cell waits until the r row of
  // the same cell has left the sigmoid, because it scales by those r values.
  item_t [STAGES-1:0] item_q;
  item_t [STAGES-1:0] item_next;
  logic [CHUNK_W-1:0] chunk_q;
  logic [CHUNK_W-1:0] chunk_now;
  logic [TAG_W-1:0] chunk_tag_q;
  logic r_busy;
  logic issue;

  always_comb begin
    r_busy = 1'b0;
    for (int stage = 0; stage <= ST_ACT; stage++) begin
      r_busy = r_busy || (item_q[stage].valid && item_q[stage].gru_r);
    end
  end

  // A row of another tag starts at chunk 0 even if the kill of a half-issued row
  // arrives in the same cycle.
  assign chunk_now = row.meta.tag == chunk_tag_q ? chunk_q : '0;
  assign issue = enable_q && row.valid && row_live && !(row_item.gru_n && r_busy);
  assign row.ready = (issue && chunk_now == LAST_CHUNK) || (row.valid && !row_live);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_q <= '0;
      chunk_tag_q <= '0;
    end else if (row.valid && row.ready) begin
      chunk_q <= '0;
    end else if (issue) begin
      chunk_q <= chunk_now + CHUNK_W'(1);
      chunk_tag_q <= row.meta.tag;
    end else if (step.kill_valid && step.kill_tag == chunk_tag_q) begin
      chunk_q <= '0;
    end
  end

  // Item pipeline
  always_comb begin
    item_next = item_q;
    if (enable_q) begin
      item_next[0] = row_item;
      item_next[0].valid = issue;
      item_next[0].chunk = chunk_now;
      for (int stage = 1; stage < STAGES; stage++) begin
        item_next[stage] = item_q[stage-1];
      end
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      if (step.kill_valid && item_next[stage].meta.tag == step.kill_tag) begin
        item_next[stage].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_q <= '0;
    end else begin
      item_q <= item_next;
    end
  end

  // Issue registers
  logic [ACT_LANES-1:0][ACC_W-1:0] sx_0;
  logic [ACT_LANES-1:0][ACC_W-1:0] sh_0;
  logic [MULT_W-1:0] x_mult_0;
  logic [SHIFT_W-1:0] x_shift_0;
  logic [MULT_W-1:0] h_mult_0;
  logic [SHIFT_W-1:0] h_shift_0;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        sx_0[lane] <= row.acc_x[int'(chunk_now)*ACT_LANES+lane];
        sh_0[lane] <= row.acc_h[int'(chunk_now)*ACT_LANES+lane];
      end
      x_mult_0  <= x_mult;
      x_shift_0 <= x_shift;
      h_mult_0  <= h_mult;
      h_shift_0 <= h_shift;
    end
  end

  // Output buffer
  item_t [FIFO_DEPTH-1:0] fifo_item_q;
  logic [FIFO_DEPTH-1:0][ACT_LANES-1:0][ACT_OUT_W-1:0] fifo_value_q;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count_q;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count_next;
  logic [$clog2(FIFO_DEPTH)-1:0] fifo_read_q;
  logic [$clog2(FIFO_DEPTH)-1:0] fifo_write_q;
  logic [ACT_LANES-1:0][ACT_OUT_W-1:0] out_value;
  logic fifo_push;
  logic fifo_pop;

  // Lanes
  for (genvar lane = 0; lane < ACT_LANES; lane++) begin : g_lane
    logic signed [MID_W-1:0] qx;
    logic signed [MID_W-1:0] qh;
    logic signed [MID_W-1:0] qh_gated;
    logic signed [MID_W-1:0] qx_delay[ST_PARTS+1:ST_GATED];
    logic [MULT_W-1:0] gate_mult;
    logic [SHIFT_W-1:0] gate_shift;
    logic signed [SUM_W-1:0] sum_11;
    logic signed [ACT_IN_W-1:0] act_in_12;
    logic signed [W8_W-1:0] linear_12;
    logic signed [W8_W-1:0] linear_delay[ST_CLAMP+1:ST_ACT];
    logic signed [ACT_OUT_W-1:0] activated;
    logic signed [ACC_W-1:0] scale_in;
    logic [MULT_W-1:0] scale_mult;
    logic [SHIFT_W-1:0] scale_shift;
    logic signed [MID_W-1:0] scaled;
    logic [ACT_CHUNKS-1:0][R_W-1:0] r_value;
    logic [ACT_OUT_W-1:0] lane_out;

    // Input and recurrent parts
    bnp_act_rq u_rq_x (
        .clk(clk),
        .enable(enable_q),
        .value(sx_0[lane]),
        .mult(x_mult_0),
        .shift(x_shift_0),
        .result(qx)
    );

    bnp_act_rq u_rq_h (
        .clk(clk),
        .enable(enable_q),
        .value(sh_0[lane]),
        .mult(h_mult_0),
        .shift(h_shift_0),
        .result(qh)
    );

    // GRU n scales its recurrent part by r; every other row passes through as 1.0
    assign gate_mult = item_q[ST_PARTS].gru_n ?
        MULT_W'(r_value[item_q[ST_PARTS].chunk]) : MULT_W'(1);
    assign gate_shift = item_q[ST_PARTS].gru_n ? SHIFT_W'(R_SHIFT) : '0;

    bnp_act_rq u_rq_gate (
        .clk(clk),
        .enable(enable_q),
        .value(ACC_W'(qh)),
        .mult(gate_mult),
        .shift(gate_shift),
        .result(qh_gated)
    );

    always_ff @(posedge clk) begin
      if (enable_q) begin
        qx_delay[ST_PARTS+1] <= qx;
        for (int stage = ST_PARTS + 2; stage <= ST_GATED; stage++) begin
          qx_delay[stage] <= qx_delay[stage-1];
        end
      end
    end

    // Add and saturate once
    always_ff @(posedge clk) begin
      if (enable_q) begin
        sum_11 <= SUM_W'(qx_delay[ST_GATED]) + SUM_W'(qh_gated);
      end
    end

    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (sum_11 > SUM_W'(ACT_MAX)) begin
          act_in_12 <= ACT_MAX;
        end else if (sum_11 < -SUM_W'(ACT_MAX)) begin
          act_in_12 <= -ACT_MAX;
        end else begin
          act_in_12 <= ACT_IN_W'(sum_11);
        end

        if (sum_11 > SUM_W'(INT8_MAX)) begin
          linear_12 <= INT8_MAX;
        end else if (sum_11 < 0 && item_q[ST_SUM].out_kind == OUT_RELU) begin
          linear_12 <= '0;
        end else if (sum_11 < -SUM_W'(INT8_MAX) - 1) begin
          linear_12 <= -INT8_MAX - 1;
        end else begin
          linear_12 <= W8_W'(sum_11);
        end
      end
    end

    // Sigmoid or tanh
    bnp_act_fn u_fn (
        .clk(clk),
        .enable(enable_q),
        .tanh_sel(item_q[ST_CLAMP].tanh_sel),
        .a(act_in_12),
        .y(activated)
    );

    always_ff @(posedge clk) begin
      if (enable_q) begin
        linear_delay[ST_CLAMP+1] <= linear_12;
        for (int stage = ST_CLAMP + 2; stage <= ST_ACT; stage++) begin
          linear_delay[stage] <= linear_delay[stage-1];
        end
      end
    end

    // GRU r of the current cell, kept as the r row leaves the sigmoid
    always_ff @(posedge clk) begin
      if (enable_q && item_q[ST_ACT].valid && item_q[ST_ACT].gru_r) begin
        r_value[item_q[ST_ACT].chunk] <= R_W'(activated);
      end
    end

    // Output requantization of FC rows; the others pass through as 1.0
    assign scale_in = (item_q[ST_ACT].out_kind == OUT_LINEAR ||
                       item_q[ST_ACT].out_kind == OUT_RELU) ?
        ACC_W'(linear_delay[ST_ACT]) : ACC_W'(activated);
    assign scale_mult = item_q[ST_ACT].out_mult;
    assign scale_shift = item_q[ST_ACT].out_shift;

    bnp_act_rq u_rq_out (
        .clk(clk),
        .enable(enable_q),
        .value(scale_in),
        .mult(scale_mult),
        .shift(scale_shift),
        .result(scaled)
    );

    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (item_q[ST_SCALED].out_kind == OUT_GATE) begin
          lane_out <= ACT_OUT_W'(scaled);
        end else if (scaled > MID_W'(INT8_MAX)) begin
          lane_out <= ACT_OUT_W'(INT8_MAX);
        end else if (scaled < -MID_W'(INT8_MAX) - 1) begin
          lane_out <= -ACT_OUT_W'(INT8_MAX) - 1;
        end else begin
          lane_out <= ACT_OUT_W'(scaled);
        end
      end
    end

    assign out_value[lane] = lane_out;
  end

  // Output buffer
  assign fifo_push = enable_q && item_q[ST_OUT].valid;
  assign fifo_pop = fifo_count_q != '0 && (!fifo_item_q[fifo_read_q].valid || gate.ready);
  assign fifo_count_next = fifo_count_q + fifo_push - fifo_pop;

  assign gate.valid = fifo_count_q != '0 && fifo_item_q[fifo_read_q].valid;
  assign gate.meta = fifo_item_q[fifo_read_q].meta;
  assign gate.chunk = fifo_item_q[fifo_read_q].chunk;
  assign gate.value = fifo_value_q[fifo_read_q];

  assign finish_valid = gate.valid && gate.ready && fifo_item_q[fifo_read_q].ends_step &&
      gate.chunk == LAST_CHUNK;
  assign finish_tag = gate.meta.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_item_q <= '0;
      fifo_count_q <= '0;
      fifo_read_q <= '0;
      fifo_write_q <= '0;
      enable_q <= 1'b1;
    end else begin
      if (fifo_push) begin
        fifo_item_q[fifo_write_q] <= item_q[ST_OUT];
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
        if (step.kill_valid && fifo_item_q[entry].meta.tag == step.kill_tag &&
            !(fifo_push && entry == int'(fifo_write_q))) begin
          fifo_item_q[entry].valid <= 1'b0;
        end
      end
      if (fifo_push && step.kill_valid && item_q[ST_OUT].meta.tag == step.kill_tag) begin
        fifo_item_q[fifo_write_q].valid <= 1'b0;
      end
      fifo_count_q <= fifo_count_next;
      enable_q <= int'(fifo_count_next) < FIFO_DEPTH;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_value_q[fifo_write_q] <= out_value;
    end
  end

endmodule
