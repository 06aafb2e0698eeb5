// Activation unit. We drain each row from the MAC hold register in chunks of
// ACT_LANES streams and send every chunk down one fixed-length pipeline: the two
// requantizations, the GRU reset-gate scaling, the saturating add, sigmoid or tanh,
// and the output requantization of FC rows. Every row kind takes the same path, so
// chunks leave in the order they entered. A stall from the cell update freezes the
// whole pipeline through a registered enable, and a two-entry buffer at the output
// catches the chunk that was already on its way. GRU r rows also take a short side
// path to a sigmoid of their own, so their values are ready before the n row of the
// same cell reaches its scaling stage. The unit belongs to row engine ENGINE, and a
// step in which that engine has no unit is reported done at once.
module bnp_act
  import bnp_pkg::*;
  import bnp_act_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic              clk,
    input logic              rst_n,
          bnp_step_if.unit   step,
          bnp_row_if.sink    row,
          bnp_gate_if.source gate
);

  localparam int STAGES = ACT_STAGES;
  localparam int FIFO_DEPTH = 2;
  localparam logic [CHUNK_W-1:0] LAST_CHUNK = CHUNK_W'(ACT_CHUNKS - 1);

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [MULT_W-1:0]  mult;
  } pair_t;

  typedef struct packed {
    layer_type_e ltype;
    logic proj_rows;
    logic empty;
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
  // killed step has nothing left inside, so it is reported at once. So is a step in
  // which this engine has no unit.
  act_params_t cmd_params;
  logic gate_units;
  logic proj_units;
  logic [1:0] queue_valid;
  logic [1:0][TAG_W-1:0] queue_tag;
  act_params_t [1:0] queue_params;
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

  // The queue keeps the requantization pairs without their reserved bits
  always_comb begin
    cmd_params.ltype = step.cmd.ltype;
    cmd_params.proj_rows = proj_units;
    cmd_params.empty = !gate_units && !proj_units;
    cmd_params.fc_act = step.cmd.fc_act;
    for (int pair = 0; pair < 8; pair++) begin
      cmd_params.gate_rq[pair] = {step.cmd.gate_rq[pair].shift, step.cmd.gate_rq[pair].mult};
    end
    cmd_params.proj_rq = {step.cmd.proj_rq.shift, step.cmd.proj_rq.mult};
    cmd_params.out_rq  = {step.cmd.out_rq.shift, step.cmd.out_rq.mult};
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
        finish_q[entry] <= queue_valid[entry] && !queue_drop[entry] &&
            (queue_params[entry].empty || (finish_valid && queue_tag[entry] == finish_tag));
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
    row_item.ends_step = row.meta.last && (!row_cmd.proj_rows || row.meta.kind == RK_PROJ);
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
  logic [STAGES-1:0] item_valid_q;
  logic [STAGES-1:0] item_valid_next;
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
  // also restarts on a kill of the tag that issued last, if that row is still open.
  always_comb begin
    chunk_next = chunk_q;
    if (step.kill_valid && ((row.valid && step.kill_tag == row.meta.tag) ||
                            (step.kill_tag == issue_tag_q && chunk_q != '0))) begin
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

  // Item pipeline. The valid bits are kept apart from the payload, so only they are
  // reset and the payload is a plain enabled register.
  always_comb begin
    item_valid_next = item_valid_q;
    item_next = item_q;
    if (enable_q) begin
      item_valid_next[0] = issue && row_live;
      item_next[0] = row_item;
      item_next[0].chunk = chunk_q;
      for (int stage = 1; stage < STAGES; stage++) begin
        item_valid_next[stage] = item_valid_q[stage-1];
        item_next[stage] = item_q[stage-1];
      end
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      if (step.kill_valid && item_next[stage].meta.tag == step.kill_tag) begin
        item_valid_next[stage] = 1'b0;
      end
    end
  end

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

  // Output requantization pair, looked up by tag a stage ahead. The step of a valid
  // item is still in the queue, because it finishes only after its last chunk leaves.
  logic out_first;
  logic [MULT_W-1:0] out_mult_q;
  logic [SHIFT_W-1:0] out_shift_q;

  assign out_first = queue_valid[0] && !queue_drop[0] && queue_tag[0] == item_q[ST_ACT-1].meta.tag;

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
  logic [FIFO_DEPTH-1:0] fifo_valid_q;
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
    bnp_act_lane u_lane (
        .clk(clk),
        .enable(enable_q),
        .sx(sx_0[lane]),
        .sh(sh_0[lane]),
        .x_mult(x_mult_0),
        .x_shift(x_shift_0),
        .h_mult(h_mult_0),
        .h_shift(h_shift_0),
        .r_write(item_valid_q[ST_R_OUT] && item_q[ST_R_OUT].gru_r),
        .r_write_chunk(item_q[ST_R_OUT].chunk),
        .scale_by_r(item_q[ST_SCALE].gru_n),
        .scale_chunk(item_q[ST_SCALE].chunk),
        .relu(item_q[ST_SUM].out_kind == OUT_RELU),
        .tanh_sel(item_q[ST_CLAMP].tanh_sel),
        .pass_linear(item_q[ST_ACT].out_kind == OUT_LINEAR || item_q[ST_ACT].out_kind == OUT_RELU),
        .out_mult(out_mult_q),
        .out_shift(out_shift_q),
        .gate_row(item_q[ST_SCALED].out_kind == OUT_GATE),
        .value(out_value[lane])
    );
  end

  // Output buffer
  assign fifo_push = enable_q && item_valid_q[ST_OUT];
  assign fifo_pop = fifo_count_q != '0 && (!fifo_valid_q[fifo_read_q] || gate.ready);
  assign fifo_count_next = fifo_count_q + fifo_push - fifo_pop;
  assign next_enable = int'(fifo_count_next) < FIFO_DEPTH;

  assign gate.valid = fifo_count_q != '0 && fifo_valid_q[fifo_read_q];
  assign gate.meta = fifo_item_q[fifo_read_q].meta;
  assign gate.chunk = fifo_item_q[fifo_read_q].chunk;
  assign gate.value = fifo_value_q[fifo_read_q];

  assign finish_valid = gate.valid && gate.ready && fifo_item_q[fifo_read_q].ends_step &&
      gate.chunk == LAST_CHUNK;
  assign finish_tag = gate.meta.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_valid_q <= '0;
      fifo_item_q <= '0;
      fifo_count_q <= '0;
      fifo_read_q <= '0;
      fifo_write_q <= '0;
      enable_q <= 1'b1;
    end else begin
      if (fifo_push) begin
        fifo_valid_q[fifo_write_q] <= 1'b1;
        fifo_item_q[fifo_write_q] <= item_q[ST_OUT];
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
        if (step.kill_valid && fifo_item_q[entry].meta.tag == step.kill_tag &&
            !(fifo_push && entry == int'(fifo_write_q))) begin
          fifo_valid_q[entry] <= 1'b0;
        end
      end
      if (fifo_push && step.kill_valid && item_q[ST_OUT].meta.tag == step.kill_tag) begin
        fifo_valid_q[fifo_write_q] <= 1'b0;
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
