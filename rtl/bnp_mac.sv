// MAC array. Each group issues one operand read, multiplies its lanes by every
// stream's operands, reduces the products in a two-stage balanced adder tree and adds
// the sum into the input or recurrent accumulator of each stream. At the end of a row
// the biases are added with saturation on the way into the hold register. Groups are
// held back before the operand read whenever a finished row could find no place, so
// nothing past the read ever has to stall. The array is row engine ENGINE and sees only
// the groups of its own units, so a step in which it has none is done at once.
//
// Timing at the unit boundary: grp.ready is a flop (a skid register takes the group
// that arrives while the issue stage waits), the operand buffer's running-step state
// is registered on the way in, so everything this unit drives toward the weight
// decoder and the operand buffer comes from its own flops. row.ready only moves the
// hold register and the skid rows; the issue stage sees it through the credit count.
module bnp_mac
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_wgrp_if.sink grp,
    bnp_opread_if.array rd,
    bnp_row_if.source row
);

  // The skid rows fill at most 8,192 bits of flops, two rows at full size and eight at
  // pnr size, and every row in flight past the operand read holds a credit. Two rows and
  // the hold register cover the round trip from the operand read to the activation
  // unit's take, so rows of one group still issue every ACT_CHUNKS cycles.
  localparam int ROW_BITS = STREAMS * 2 * ACC_W;
  localparam int SKID_BY_SIZE = 8192 / ROW_BITS;
  localparam int SKID_ROWS = (SKID_BY_SIZE < 1) ? 1 : ((SKID_BY_SIZE > 8) ? 8 : SKID_BY_SIZE);
  localparam int SKID_PTR_W = (SKID_ROWS > 1) ? $clog2(SKID_ROWS) : 1;
  localparam int ROW_CREDITS = SKID_ROWS + 1;
  localparam int OWED_W = $clog2(ROW_CREDITS + 1);
  localparam int PIPE_STAGES = 5;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    part_e part;
    logic sor;
    logic eor;
    row_meta_t meta;
    logic [ACC_W-1:0] bias_x;
    logic [ACC_W-1:0] bias_h;
  } item_t;

  typedef struct packed {
    row_meta_t meta;
    logic [STREAMS-1:0][ACC_W-1:0] acc_x;
    logic [STREAMS-1:0][ACC_W-1:0] acc_h;
  } row_t;

  // This engine's share of a step: whether its final rows are projection rows, and
  // whether it has no unit in either phase
  typedef struct packed {
    logic proj_rows;
    logic empty;
  } share_t;

  // Command queue. Head and pop are read only by the bound checker, push and
  // push_index not at all.
  share_t cmd_share;
  logic gate_units;
  logic proj_units;
  logic [1:0][TAG_W-1:0] entry_tag;
  share_t [1:0] entry_share;
  logic [1:0] valid;
  logic [1:0] dead;
  logic [1:0] finish;
  /* verilator lint_off UNUSEDSIGNAL */
  logic head;
  logic push;
  logic push_index;
  logic pop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] kill_hit;
  logic [1:0] holds;

  // Skid register in front of the issue stage
  logic spare_valid;
  wgroup_t spare;

  // Operand buffer's running step, registered on the way in
  logic gate_ready_q;
  logic [TAG_W-1:0] gate_tag_q;
  logic gate_half_q;
  logic proj_ready_q;
  logic [TAG_W-1:0] proj_tag_q;
  logic proj_half_q;

  // Group issue stage
  logic s0_valid;
  wgroup_t s0;
  logic s0_dead;
  logic s0_phase_ok;
  logic s0_credit_ok;
  logic s0_fire;
  logic s0_take;
  logic [OWED_W-1:0] owed;

  // Read stages and accumulators
  logic [PIPE_STAGES-1:0] stage_valid;
  item_t [PIPE_STAGES-1:0] stage;
  logic [1:0][LANES-1:0][W8_W-1:0] read_weight;
  logic acc_keep;
  logic acc_add_x;
  logic acc_add_h;
  logic [STREAMS-1:0][ACC_W-1:0] acc_x;
  logic [STREAMS-1:0][ACC_W-1:0] acc_h;

  // Bias stage, hold register and skid rows
  logic bias_valid;
  row_meta_t bias_meta;
  logic [ACC_W-1:0] bias_x;
  logic [ACC_W-1:0] bias_h;
  logic bias_dead;
  logic new_row;
  row_t biased;
  logic hold_valid;
  row_t hold;
  logic hold_dead;
  logic hold_pop;
  // The sums are a packed array, so synthesis keeps them as flops rather than as a
  // memory over its 4,096-bit limit.
  row_meta_t skid_meta[SKID_ROWS];
  logic [SKID_ROWS-1:0][ROW_BITS-1:0] skid_sums;
  logic [SKID_ROWS-1:0] skid_valid;
  logic [SKID_PTR_W-1:0] skid_rd;
  logic [SKID_PTR_W-1:0] skid_wr;
  logic [$clog2(SKID_ROWS+1)-1:0] skid_count;
  logic skid_push;
  logic skid_pop;
  logic final_row;

  function automatic logic [SKID_PTR_W-1:0] skid_next(input logic [SKID_PTR_W-1:0] ptr);
    return (ptr == SKID_PTR_W'(SKID_ROWS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [ACC_W-1:0] sat32(input logic [ACC_W-1:0] a, input logic [ACC_W-1:0] b);
    logic [ACC_W:0] sum;
    sum = {a[ACC_W-1], a} + {b[ACC_W-1], b};
    if (sum[ACC_W] != sum[ACC_W-1]) begin
      return sum[ACC_W] ? {1'b1, {(ACC_W - 1) {1'b0}}} : {1'b0, {(ACC_W - 1) {1'b1}}};
    end
    return sum[ACC_W-1:0];
  endfunction

  // Killed steps, registered and in the kill cycle
  function automatic logic tag_dead(input logic [TAG_W-1:0] tag);
    logic result;
    result = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if (valid[e] && dead[e] && (entry_tag[e] == tag)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic tag_dying(input logic [TAG_W-1:0] tag);
    return tag_dead(tag) || (kill_hit[0] && (entry_tag[0] == tag)) ||
        (kill_hit[1] && (entry_tag[1] == tag));
  endfunction

  // This engine's units in each phase of the command
  assign gate_units = engine_has_units(
      phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_GATE), ENGINE
  );
  assign proj_units = engine_has_units(
      phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_PROJ), ENGINE
  );
  assign cmd_share.proj_rows = proj_units;
  assign cmd_share.empty = !gate_units && !proj_units;

  // Queue: the shared step queue with this engine's share as payload. A step is done
  // the cycle after its final row is taken, at once if the engine has no unit in it,
  // or once nothing of a killed step is left. The array raises no errors of its own.
  bnp_step_queue #(
      .payload_t(share_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_share),
      .finish(finish),
      .idle(~holds),
      .error_valid(2'b00),
      .error_status({ST_OK, ST_OK}),
      .head(head),
      .push(push),
      .push_index(push_index),
      .pop(pop),
      .entry_valid(valid),
      .entry_tag(entry_tag),
      .entry_payload(entry_share),
      .entry_drop(dead),
      .kill_hit(kill_hit)
  );

  // The operand buffer's view of the running step, one cycle old. It drops a ready
  // only after the phase's end pulse or a cycle after a kill, and the array has
  // issued its last read of that phase or knows of the kill by then, so the read
  // below never finds the half gone. A read may go out in the cycle of its step's
  // kill; the buffer keeps a killed step's halves for at least that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_ready_q <= 1'b0;
      proj_ready_q <= 1'b0;
    end else begin
      gate_ready_q <= rd.gate_ready;
      proj_ready_q <= rd.proj_ready;
    end
  end

  always_ff @(posedge clk) begin
    gate_tag_q  <= rd.gate_tag;
    gate_half_q <= rd.gate_half;
    proj_tag_q  <= rd.proj_tag;
    proj_half_q <= rd.proj_half;
  end

  // Issue stage, waiting for the operand half of the step and for row room. The read
  // depends on flops only: a kill in this cycle drops the group only from the next.
  assign s0_phase_ok = (s0.phase == PH_PROJ) ? (proj_ready_q && (proj_tag_q == s0.tag)) :
      (gate_ready_q && (gate_tag_q == s0.tag));
  assign s0_credit_ok = !s0.eor || (32'(owed) < ROW_CREDITS);
  assign s0_fire = s0_valid && !tag_dead(s0.tag) && s0_phase_ok && s0_credit_ok;
  assign s0_dead = s0_valid && tag_dying(s0.tag);
  assign s0_take = !s0_valid || s0_fire || s0_dead;

  assign rd.rd_valid = s0_fire;
  assign rd.rd_half = (s0.phase == PH_PROJ) ? proj_half_q : gate_half_q;
  assign rd.rd_offset = s0.offset;
  assign rd.gate_end = s0_fire && s0.eor && s0.row.last && (s0.phase == PH_GATE);
  assign rd.proj_end = s0_fire && s0.eor && s0.row.last && (s0.phase == PH_PROJ);
  assign rd.end_tag = s0.tag;

  // Skid register: a group that arrives while the issue stage waits lands here, and
  // the decoder sees ready drop a cycle later. The issue stage takes the skid
  // register first, so groups keep their order.
  assign grp.ready = !spare_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      spare_valid <= 1'b0;
    end else if (s0_take) begin
      s0_valid <= spare_valid || grp.valid;
      spare_valid <= 1'b0;
    end else if (grp.valid) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_take) begin
      s0 <= spare_valid ? spare : grp.group;
    end
    if (!s0_take && !spare_valid && grp.valid) begin
      spare <= grp.group;
    end
  end

  // Two stages of read latency, then multiply, two tree halves and accumulate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      bias_valid  <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[PIPE_STAGES-2:0], s0_fire};
      bias_valid  <= stage_valid[PIPE_STAGES-1] && stage[PIPE_STAGES-1].eor;
    end
  end

  always_ff @(posedge clk) begin
    stage[0].tag <= s0.tag;
    stage[0].part <= s0.part;
    stage[0].sor <= s0.sor;
    stage[0].eor <= s0.eor;
    stage[0].meta <= s0.row;
    stage[0].bias_x <= s0.bias_x;
    stage[0].bias_h <= s0.bias_h;
    read_weight[0] <= s0.weight;
    stage[1] <= stage[0];
    read_weight[1] <= read_weight[0];
    for (int i = 2; i < PIPE_STAGES; i++) begin
      stage[i] <= stage[i-1];
    end
    bias_meta <= stage[PIPE_STAGES-1].meta;
    bias_x <= stage[PIPE_STAGES-1].bias_x;
    bias_h <= stage[PIPE_STAGES-1].bias_h;
  end

  // Stage 2 sees the operands of the read issued two cycles earlier. The start-of-row
  // group loads its part and clears the other one. The controls are registered a
  // stage early and gate the adder's operands, so the accumulate is one 32-bit add.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_keep  <= 1'b1;
      acc_add_x <= 1'b0;
      acc_add_h <= 1'b0;
    end else begin
      acc_keep  <= !(stage_valid[PIPE_STAGES-2] && stage[PIPE_STAGES-2].sor);
      acc_add_x <= stage_valid[PIPE_STAGES-2] && (stage[PIPE_STAGES-2].part == PART_X);
      acc_add_h <= stage_valid[PIPE_STAGES-2] && (stage[PIPE_STAGES-2].part != PART_X);
    end
  end

  // Multiply, tree and accumulate per stream
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [LANES-1:0][W8_W-1:0] operand;

    for (genvar j = 0; j < LANES; j++) begin : g_lane
      assign operand[j] = rd.rd_data[j][s];
    end

    bnp_mac_stream u_stream (
        .clk(clk),
        .weight(read_weight[1]),
        .operand(operand),
        .acc_keep(acc_keep),
        .acc_add_x(acc_add_x),
        .acc_add_h(acc_add_h),
        .acc_x(acc_x[s]),
        .acc_h(acc_h[s])
    );
  end

  // Bias add on the way into the hold register
  assign bias_dead = tag_dead(bias_meta.tag);
  assign new_row   = bias_valid && !bias_dead;

  always_comb begin
    biased.meta = bias_meta;
    for (int s = 0; s < STREAMS; s++) begin
      biased.acc_x[s] = sat32(acc_x[s], bias_x);
      biased.acc_h[s] = sat32(acc_h[s], bias_h);
    end
  end

  // Hold register and skid rows, where rows of a killed step are popped unseen
  assign hold_dead = tag_dead(hold.meta.tag);
  assign row.valid = hold_valid && !hold_dead;
  assign row.meta  = hold.meta;
  assign row.acc_x = hold.acc_x;
  assign row.acc_h = hold.acc_h;
  assign hold_pop  = hold_valid && (row.ready || hold_dead);
  assign skid_pop  = (!hold_valid || hold_pop) && (skid_count != '0);
  assign skid_push = new_row && ((hold_valid && !hold_pop) || (skid_count != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      skid_valid <= '0;
      skid_rd <= '0;
      skid_wr <= '0;
      skid_count <= '0;
      owed <= '0;
    end else begin
      if (!hold_valid || hold_pop) begin
        hold_valid <= skid_pop || new_row;
      end
      if (skid_pop) begin
        skid_valid[skid_rd] <= 1'b0;
        skid_rd <= skid_next(skid_rd);
      end
      if (skid_push) begin
        skid_valid[skid_wr] <= 1'b1;
        skid_wr <= skid_next(skid_wr);
      end
      skid_count <= skid_count + ($clog2(
          SKID_ROWS + 1
      ))'(skid_push) - ($clog2(
          SKID_ROWS + 1
      ))'(skid_pop);
      owed <= owed + OWED_W'(s0_fire && s0.eor) - OWED_W'(hold_pop) -
          OWED_W'(bias_valid && bias_dead);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      hold <= {skid_meta[skid_rd], skid_sums[skid_rd]};
    end else if ((!hold_valid || hold_pop) && new_row) begin
      hold <= biased;
    end
    if (skid_push) begin
      skid_meta[skid_wr] <= biased.meta;
      skid_sums[skid_wr] <= {biased.acc_x, biased.acc_h};
    end
  end

  // Anything of a queue entry still inside
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      holds[e] = (spare_valid && (spare.tag == entry_tag[e])) ||
          (s0_valid && (s0.tag == entry_tag[e])) ||
          (bias_valid && (bias_meta.tag == entry_tag[e])) ||
          (hold_valid && (hold.meta.tag == entry_tag[e]));
      for (int i = 0; i < PIPE_STAGES; i++) begin
        if (stage_valid[i] && (stage[i].tag == entry_tag[e])) begin
          holds[e] = 1'b1;
        end
      end
      for (int i = 0; i < SKID_ROWS; i++) begin
        if (skid_valid[i] && (skid_meta[i].tag == entry_tag[e])) begin
          holds[e] = 1'b1;
        end
      end
    end
  end

  // Done after this engine's final row, or once a killed step is gone. The gate rows
  // of a projected step are final only where the engine has no projection row.
  always_comb begin
    final_row = hold.meta.last;
    for (int e = 0; e < 2; e++) begin
      if (valid[e] && (entry_tag[e] == hold.meta.tag) && entry_share[e].proj_rows &&
          (hold.meta.kind != RK_PROJ)) begin
        final_row = 1'b0;
      end
    end
  end

  // Final row taken, one cycle later. A step without a unit here finishes as a level.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        finish[e] <= valid[e] && (entry_share[e].empty || (row.valid && row.ready && final_row &&
            (entry_tag[e] == hold.meta.tag)));
      end
    end
  end

endmodule
