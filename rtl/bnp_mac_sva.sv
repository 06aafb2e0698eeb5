// MAC array checker, bound into every bnp_mac
module bnp_mac_sva
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0,
    parameter int ROW_CREDITS = 2,
    parameter int SKID_ROWS = 1,
    parameter int PIPE_STAGES = 5
) (
    input logic clk,
    input logic rst_n,
    input logic grp_valid,
    input logic grp_ready,
    input logic spare_valid,
    input logic s0_valid,
    input logic s0_take,
    input logic bias_valid,
    input logic cmd_valid,
    input logic cmd_ready,
    input step_cmd_t cmd,
    input logic done_valid,
    input logic [TAG_W-1:0] done_tag,
    input status_e done_status,
    input logic pop,
    input logic [1:0] valid,
    input logic head,
    input logic [1:0][TAG_W-1:0] entry_tag,
    input wgroup_t group,
    input logic s0_fire,
    input logic s0_eor,
    input logic s0_last,
    input phase_e s0_phase,
    input logic [TAG_W-1:0] s0_tag,
    input logic rd_valid,
    input logic gate_ready,
    input logic [TAG_W-1:0] gate_tag,
    input logic proj_ready,
    input logic [TAG_W-1:0] proj_tag,
    input logic gate_end,
    input logic proj_end,
    input logic [31:0] owed,
    input logic [31:0] skid_count,
    input logic skid_push,
    input logic skid_pop,
    input logic row_valid,
    input logic row_ready,
    input row_meta_t row_meta,
    input logic hold_dead
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Step handshake
  a_cmd_room :
  assert property (cmd_valid |-> cmd_ready);
  a_pop_valid :
  assert property (pop |-> valid[head]);

  // Units of each step, by tag, as the decoder deals them to this engine
  logic [STEP_TAGS-1:0][DIM_W-1:0] gate_units;
  logic [STEP_TAGS-1:0][DIM_W-1:0] proj_units;
  logic [STEP_TAGS-1:0][1:0] last_gate;
  logic [31:0] group_units;
  logic group_last;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      gate_units[cmd.tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE);
      proj_units[cmd.tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ);
      case (cmd.ltype)
        LT_LSTM, LT_PLSTM: last_gate[cmd.tag] <= 2'd3;
        LT_GRU: last_gate[cmd.tag] <= 2'd2;
        default: last_gate[cmd.tag] <= 2'd0;
      endcase
    end
  end

  assign group_units = 32'((group.phase == PH_PROJ) ? proj_units[group.tag] : gate_units[group.tag]);
  assign group_last = (32'(group.row.index) + ENGINES >= group_units) &&
      ((group.row.kind != RK_GATE) || (group.row.gate == last_gate[group.tag]));

  // Every group is of one of this engine's units, so none comes for a phase in which
  // it has no unit, and row.last marks its last row of the phase
  a_grp_own_unit :
  assert property (grp_valid && grp_ready |-> 32'(group.row.index) % ENGINES == ENGINE);
  a_grp_in_phase :
  assert property (grp_valid && grp_ready |-> 32'(group.row.index) < group_units);
  a_grp_last :
  assert property (grp_valid && grp_ready |-> group.row.last == group_last);
  a_row_own_unit :
  assert property (row_valid |-> 32'(row_meta.index) % ENGINES == ENGINE);

  // A step without a unit here is reported without waiting for anything
  logic head_empty;

  assign head_empty = !engine_has_units(
      gate_units[entry_tag[head]], ENGINE
  ) && !engine_has_units(
      proj_units[entry_tag[head]], ENGINE
  );

  a_empty_done :
  assert property (valid[head] && head_empty && !pop |=> pop);

  // Group acceptance is the skid register's state, a flop, and the skid register
  // only fills behind a group that waits in the issue stage
  a_grp_ready :
  assert property (grp_ready == !spare_valid);
  a_skid_behind :
  assert property (spare_valid |-> s0_valid);
  a_skid_fill :
  assert property (grp_valid && grp_ready && !s0_take |=> spare_valid);

  // Operand reads only for the running step's phase, one end per phase. The read is
  // decided on the buffer's state of the cycle before, which must still hold.
  a_read_gate :
  assert property (rd_valid && s0_phase == PH_GATE |-> gate_ready && gate_tag == s0_tag);
  a_read_proj :
  assert property (rd_valid && s0_phase == PH_PROJ |-> proj_ready && proj_tag == s0_tag);
  a_read_gate_before :
  assert property (rd_valid && s0_phase == PH_GATE |-> $past(
      gate_ready
  ) && $past(
      gate_tag
  ) == s0_tag);
  a_read_proj_before :
  assert property (rd_valid && s0_phase == PH_PROJ |-> $past(
      proj_ready
  ) && $past(
      proj_tag
  ) == s0_tag);
  a_read_fire :
  assert property (rd_valid == s0_fire);
  a_end_read :
  assert property (gate_end || proj_end |-> rd_valid && s0_eor && s0_last);
  a_end_one :
  assert property (!(gate_end && proj_end));

  // A row reaches the bias stage PIPE_STAGES + 1 cycles after the read of its last group
  a_row_latency :
  assert property (s0_fire && s0_eor |-> ##(PIPE_STAGES+1) bias_valid);
  a_row_latency_back :
  assert property (bias_valid |-> $past(s0_fire && s0_eor, PIPE_STAGES + 1));

  // Phase ends per step: one end for each phase in which this engine has a unit, none
  // for a phase without one, and a step reported OK has given every end it owes
  logic [STEP_TAGS-1:0] gate_end_seen;
  logic [STEP_TAGS-1:0] proj_end_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_end_seen <= '0;
      proj_end_seen <= '0;
    end else begin
      if (gate_end) begin
        gate_end_seen[s0_tag] <= 1'b1;
      end
      if (proj_end) begin
        proj_end_seen[s0_tag] <= 1'b1;
      end
      if (cmd_valid && cmd_ready) begin
        gate_end_seen[cmd.tag] <= 1'b0;
        proj_end_seen[cmd.tag] <= 1'b0;
      end
    end
  end

  a_gate_end_once :
  assert property (gate_end |-> !gate_end_seen[s0_tag] &&
      engine_has_units(gate_units[s0_tag], ENGINE));
  a_proj_end_once :
  assert property (proj_end |-> !proj_end_seen[s0_tag] &&
      engine_has_units(proj_units[s0_tag], ENGINE) && gate_end_seen[s0_tag] ==
      engine_has_units(gate_units[s0_tag], ENGINE));
  a_done_ends :
  assert property (done_valid && done_status == ST_OK |->
      gate_end_seen[done_tag] == engine_has_units(gate_units[done_tag], ENGINE) &&
      proj_end_seen[done_tag] == engine_has_units(proj_units[done_tag], ENGINE));

  // Row room: credits cover the hold register and the skid rows
  a_owed_max :
  assert property (owed <= ROW_CREDITS);
  a_skid_max :
  assert property (skid_count <= SKID_ROWS);
  a_skid_room :
  assert property (skid_push && !skid_pop |-> skid_count < SKID_ROWS);

  // A row stays until taken, unless its step was killed
  a_row_hold :
  assert property (row_valid && !row_ready |=> (row_valid && $stable(row_meta)) || hold_dead);

endmodule

bind bnp_mac bnp_mac_sva #(
    .ENGINE     (ENGINE),
    .ROW_CREDITS(ROW_CREDITS),
    .SKID_ROWS  (SKID_ROWS),
    .PIPE_STAGES(PIPE_STAGES)
) u_mac_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grp_valid(grp.valid),
    .grp_ready(grp.ready),
    .spare_valid(spare_valid),
    .s0_valid(s0_valid),
    .s0_take(s0_take),
    .bias_valid(bias_valid),
    .cmd_valid(step.cmd_valid),
    .cmd_ready(step.cmd_ready),
    .cmd(step.cmd),
    .done_valid(step.done_valid),
    .done_tag(step.done_tag),
    .done_status(step.done_status),
    .pop(pop),
    .valid(valid),
    .head(head),
    .entry_tag(entry_tag),
    .group(grp.group),
    .s0_fire(s0_fire),
    .s0_eor(s0.eor),
    .s0_last(s0.row.last),
    .s0_phase(s0.phase),
    .s0_tag(s0.tag),
    .rd_valid(rd.rd_valid),
    .gate_ready(rd.gate_ready),
    .gate_tag(rd.gate_tag),
    .proj_ready(rd.proj_ready),
    .proj_tag(rd.proj_tag),
    .gate_end(rd.gate_end),
    .proj_end(rd.proj_end),
    .owed(32'(owed)),
    .skid_count(32'(skid_count)),
    .skid_push(skid_push),
    .skid_pop(skid_pop),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .row_meta(row.meta),
    .hold_dead(hold_dead)
);
