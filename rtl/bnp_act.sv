// Activation unit. We drain each row from the MAC hold register in chunks of
// ACT_LANES streams and send every chunk down one fixed-length pipeline: the two
// requantizations, the GRU reset-gate scaling, the saturating add, sigmoid or tanh,
// and the output requantization of FC rows. Every row kind takes the same path, so
// chunks leave in the order they entered. A stall from the cell update freezes the
// whole pipeline through a registered enable, and a two-entry buffer at the output
// catches the chunk that was already on its way. GRU r rows also take a short side
// path to a sigmoid of their own, so their values are ready before the n row of the
// same cell reaches its scaling stage.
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
  localparam int SCALE_LATENCY = 2;
  // The side path leaves an r chunk's sigmoid at ST_R_OUT, and an n chunk reads it
  // at ST_SCALE. The z row lies between the two, so an n chunk issues at least
  // 2 * ACT_CHUNKS cycles after the r chunk of its cell, and ST_SCALE is placed so
  // that this is always enough. n rows never wait.
  localparam int ST_PARTS = RQ_LATENCY;
  localparam int ST_R_OUT = ST_PARTS + 2 + FN_LATENCY;
  localparam int R_SPACING = 2 * ACT_CHUNKS;
  localparam int ST_SCALE = (ST_R_OUT - R_SPACING + 1 > ST_PARTS) ?
      ST_R_OUT - R_SPACING + 1 : ST_PARTS;
  localparam int ST_GATED = ST_SCALE + SCALE_LATENCY;
  localparam int ST_SUM = ST_GATED + 1;
  localparam int ST_CLAMP = ST_SUM + 1;
  localparam int ST_ACT = ST_CLAMP + FN_LATENCY;
  localparam int ST_SCALED = ST_ACT + RQ_LATENCY;
  localparam int ST_OUT = ST_SCALED + 1;
  localparam int STAGES = ST_OUT + 1;
  localparam int FIFO_DEPTH = 2;
  localparam int SUM_W = MID_W + 1;
  localparam logic [CHUNK_W-1:0] LAST_CHUNK = CHUNK_W'(ACT_CHUNKS - 1);
  localparam logic signed [ACT_IN_W-1:0] ACT_MAX = (1 <<< (ACT_IN_W - 1)) - 1;
  localparam logic signed [W8_W-1:0] INT8_MAX = (1 <<< (W8_W - 1)) - 1;

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [MULT_W-1:0] mult;
  } pair_t;

  typedef struct packed {
    layer_type_e ltype;
    fc_act_e fc_act;
    pair_t [7:0] gate_rq;
    pair_t proj_rq;
    pair_t out_rq;
  } act_params_t;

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
  } item_t;

  logic enable_q;

  // Command queue. A step finishes the cycle after its last chunk leaves, and a
  // killed step has nothing left inside, so it is reported at once.
  act_params_t cmd_params;
  logic [1:0] queue_valid;
  logic [1:0][TAG_W-1:0] queue_tag;
  act_params_t [1:0] queue_params;
  logic [1:0] queue_drop;
  logic [1:0] finish_q;
  logic finish_valid;
  logic [TAG_W-1:0] finish_tag;

  // The queue keeps the requantization pairs without their reserved bits
  always_comb begin
    cmd_params.ltype = step.cmd.ltype;
    cmd_params.fc_act = step.cmd.fc_act;
    for (int pair = 0; pair < 8; pair++) begin
      cmd_params.gate_rq[pair] = {step.cmd.gate_rq[pair].shift, step.cmd.gate_rq[pair].mult};
    end
    cmd_params.proj_rq = {step.cmd.proj_rq.shift, step.cmd.proj_rq.mult};
    cmd_params.out_rq = {step.cmd.out_rq.shift, step.cmd.out_rq.mult};
  end

  // Queue state the unit does not need is left open
  /* verilator lint_off PINCONNECTEMPTY */
  bnp_step_queue #(
      .payload_t(act_params_t)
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
        finish_q[entry] <= finish_valid && queue_valid[entry] && !queue_drop[entry] &&
            queue_tag[entry] == finish_tag;
      end
    end
  end

  // Row lookup
  logic match_first;
  logic match_second;
  logic row_live;
  // The output pair is read from the queue later, by tag
  /* verilator lint_off UNUSEDSIGNAL */
  act_params_t row_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign match_first = queue_valid[0] && !queue_drop[0] && queue_tag[0] == row.meta.tag;
  assign match_second = queue_valid[1] && !queue_drop[1] && queue_tag[1] == row.meta.tag;
  assign row_live = (match_first || match_second) &&
      !(step.kill_valid && step.kill_tag == row.meta.tag);
  assign row_cmd = match_first ? queue_params[0] : queue_params[1];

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
            row_item.out_kind = OUT_SCALED;
            row_item.tanh_sel = row_cmd.fc_act == FA_TANH;
          end
        endcase
      end
    endcase
  end

  // Issue, one chunk per cycle. row.ready is a register: it is set for the cycle in
  // which the last chunk of the row in the hold register will issue, so a row leaves
  // the hold register exactly when its last chunk enters the pipeline.
  item_t [STAGES-1:0] item_q;
  item_t [STAGES-1:0] item_next;
  logic [CHUNK_W-1:0] chunk_q;
  logic [CHUNK_W-1:0] chunk_next;
  logic [TAG_W-1:0] issue_tag_q;
  logic ready_q;
  logic next_enable;
  logic issue;

  assign row.ready = ready_q;
  assign issue = row.valid && (chunk_q == LAST_CHUNK ? ready_q : enable_q);

  // A killed row may vanish from the hold register in its kill cycle, so the count
  // also restarts on a kill of the tag that issued last.
  always_comb begin
    chunk_next = chunk_q;
    if (step.kill_valid && ((row.valid && step.kill_tag == row.meta.tag) ||
                            step.kill_tag == issue_tag_q)) begin
      chunk_next = '0;
    end else if (issue) begin
      chunk_next = chunk_q == LAST_CHUNK ? '0 : chunk_q + CHUNK_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_q <= '0;
      issue_tag_q <= '0;
      ready_q <= 1'b0;
    end else begin
      chunk_q <= chunk_next;
      ready_q <= next_enable && chunk_next == LAST_CHUNK;
      if (issue) begin
        issue_tag_q <= row.meta.tag;
      end
    end
  end

  // Item pipeline. Only the valid bits are reset, so the rest of an item is a plain
  // enabled register.
  always_comb begin
    item_next = item_q;
    if (enable_q) begin
      item_next[0] = row_item;
      item_next[0].valid = issue && row_live;
      item_next[0].chunk = chunk_q;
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
    for (int stage = 0; stage < STAGES; stage++) begin
      if (!rst_n) begin
        item_q[stage].valid <= 1'b0;
      end else begin
        item_q[stage].valid <= item_next[stage].valid;
      end
    end
    if (enable_q) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        item_q[stage][$bits(item_t)-2:0] <= item_next[stage][$bits(item_t)-2:0];
      end
    end
  end

  // Output requantization pair, looked up by tag a stage ahead. The step of a valid
  // item is still in the queue, because it finishes only after its last chunk leaves.
  logic out_first;
  logic [MULT_W-1:0] out_mult_q;
  logic [SHIFT_W-1:0] out_shift_q;

  assign out_first = queue_valid[0] && queue_tag[0] == item_q[ST_ACT-1].meta.tag;

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (item_q[ST_ACT-1].out_kind == OUT_SCALED) begin
        out_mult_q  <= out_first ? queue_params[0].out_rq.mult : queue_params[1].out_rq.mult;
        out_shift_q <= out_first ? queue_params[0].out_rq.shift : queue_params[1].out_rq.shift;
      end else begin
        out_mult_q  <= MULT_W'(1);
        out_shift_q <= '0;
      end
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
        sx_0[lane] <= row.acc_x[int'(chunk_q)*ACT_LANES+lane];
        sh_0[lane] <= row.acc_h[int'(chunk_q)*ACT_LANES+lane];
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
    logic signed [MID_W-1:0] qh_scale_in;
    logic signed [ACT_OUT_W-1:0] gate_scale;
    logic signed [SUM_W-1:0] r_sum;
    logic signed [ACT_IN_W-1:0] r_in;
    logic signed [ACT_OUT_W-1:0] r_activated;
    logic signed [SUM_W-1:0] pre_sum;
    logic signed [ACT_IN_W-1:0] act_in;
    logic signed [W8_W-1:0] linear;
    logic signed [W8_W-1:0] linear_delay[ST_CLAMP+1:ST_ACT];
    logic signed [ACT_OUT_W-1:0] activated;
    logic signed [ACT_OUT_W-1:0] scale_in;
    logic signed [MID_W-1:0] scaled;
    logic [ACT_CHUNKS-1:0][ACT_OUT_W-1:0] r_value;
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

    // Side path of r rows: add, saturate and sigmoid without the scaling
    always_ff @(posedge clk) begin
      if (enable_q) begin
        r_sum <= SUM_W'(qx) + SUM_W'(qh);
        if (r_sum > SUM_W'(ACT_MAX)) begin
          r_in <= ACT_MAX;
        end else if (r_sum < -SUM_W'(ACT_MAX)) begin
          r_in <= -ACT_MAX;
        end else begin
          r_in <= ACT_IN_W'(r_sum);
        end
      end
    end

    bnp_act_fn u_fn_r (
        .clk(clk),
        .enable(enable_q),
        .tanh_sel(1'b0),
        .a(r_in),
        .y(r_activated)
    );

    always_ff @(posedge clk) begin
      if (enable_q && item_q[ST_R_OUT].valid && item_q[ST_R_OUT].gru_r) begin
        r_value[item_q[ST_R_OUT].chunk] <= r_activated;
      end
    end

    // GRU n scales its recurrent part by r; every other row passes through as 1.0
    if (ST_SCALE > ST_PARTS) begin : g_qh_delay
      logic signed [MID_W-1:0] qh_delay[ST_PARTS+1:ST_SCALE];

      always_ff @(posedge clk) begin
        if (enable_q) begin
          qh_delay[ST_PARTS+1] <= qh;
          for (int stage = ST_PARTS + 2; stage <= ST_SCALE; stage++) begin
            qh_delay[stage] <= qh_delay[stage-1];
          end
        end
      end

      assign qh_scale_in = qh_delay[ST_SCALE];
    end else begin : g_qh_now
      assign qh_scale_in = qh;
    end

    assign gate_scale = item_q[ST_SCALE].gru_n ?
        r_value[item_q[ST_SCALE].chunk] : ACT_OUT_W'(ACT_ONE);

    bnp_act_rscale u_rscale (
        .clk(clk),
        .enable(enable_q),
        .value(qh_scale_in),
        .scale(gate_scale),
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
        pre_sum <= SUM_W'(qx_delay[ST_GATED]) + SUM_W'(qh_gated);
      end
    end

    always_ff @(posedge clk) begin
      if (enable_q) begin
        if (pre_sum > SUM_W'(ACT_MAX)) begin
          act_in <= ACT_MAX;
        end else if (pre_sum < -SUM_W'(ACT_MAX)) begin
          act_in <= -ACT_MAX;
        end else begin
          act_in <= ACT_IN_W'(pre_sum);
        end

        if (pre_sum > SUM_W'(INT8_MAX)) begin
          linear <= INT8_MAX;
        end else if (pre_sum < 0 && item_q[ST_SUM].out_kind == OUT_RELU) begin
          linear <= '0;
        end else if (pre_sum < -SUM_W'(INT8_MAX) - 1) begin
          linear <= -INT8_MAX - 1;
        end else begin
          linear <= W8_W'(pre_sum);
        end
      end
    end

    // Sigmoid or tanh
    bnp_act_fn u_fn (
        .clk(clk),
        .enable(enable_q),
        .tanh_sel(item_q[ST_CLAMP].tanh_sel),
        .a(act_in),
        .y(activated)
    );

    always_ff @(posedge clk) begin
      if (enable_q) begin
        linear_delay[ST_CLAMP+1] <= linear;
        for (int stage = ST_CLAMP + 2; stage <= ST_ACT; stage++) begin
          linear_delay[stage] <= linear_delay[stage-1];
        end
      end
    end

    // Output requantization of FC rows; the others pass through as 1.0
    assign scale_in = (item_q[ST_ACT].out_kind == OUT_LINEAR ||
                       item_q[ST_ACT].out_kind == OUT_RELU) ?
        ACT_OUT_W'(linear_delay[ST_ACT]) : activated;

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
  assign next_enable = int'(fifo_count_next) < FIFO_DEPTH;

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
      enable_q <= next_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_value_q[fifo_write_q] <= out_value;
    end
  end

endmodule
