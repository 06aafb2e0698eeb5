// Rows of one engine at the weight decoder's output: the engine sees the units of its
// own parity in increasing order, each phase's rows once each with exactly K / LANES
// groups, its last row of each phase marked once, and a step reported OK has handed
// over its final row. A row of a failed or killed step may stop short but never ends
// early or late.
module bnp_wdec_rows_sva
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic      cmd_valid,
    input step_cmd_t cmd,

    input logic    grp_valid,
    input logic    grp_ready,
    input wgroup_t group,

    input logic                done_valid,
    input logic    [TAG_W-1:0] done_tag,
    input status_e             done_status,

    input logic [1:0]            entry_stop,
    input logic [1:0][TAG_W-1:0] entry_tag
);

  layer_type_e [STEP_TAGS-1:0] ltype;
  logic [STEP_TAGS-1:0][K_W-1:0] gate_groups;
  logic [STEP_TAGS-1:0][K_W-1:0] proj_groups;
  logic [STEP_TAGS-1:0][DIM_W-1:0] gate_units;
  logic [STEP_TAGS-1:0][DIM_W-1:0] proj_units;

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      ltype[cmd.tag] <= cmd.ltype;
      gate_groups[cmd.tag] <= (cmd.k_x + cmd.k_h) >> LANE_W;
      proj_groups[cmd.tag] <= cmd.k_p >> LANE_W;
      gate_units[cmd.tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE);
      proj_units[cmd.tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ);
    end
  end

  // Group run of the row being handed over
  logic in_open;
  logic [TAG_W-1:0] in_tag;
  phase_e in_phase;
  row_meta_t in_meta;
  logic [K_W-1:0] in_count;
  logic [K_W-1:0] in_next;
  logic [K_W-1:0] in_groups;
  logic in_take;

  assign in_take   = grp_valid && grp_ready;
  assign in_next   = group.sor ? K_W'(1) : in_count + 1'b1;
  assign in_groups = (group.phase == PH_PROJ) ? proj_groups[group.tag] : gate_groups[group.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open  <= 1'b0;
      in_count <= '0;
    end else if (in_take) begin
      in_open  <= !group.eor;
      in_tag   <= group.tag;
      in_phase <= group.phase;
      in_meta  <= group.row;
      in_count <= in_next;
    end
  end

  // Rows of this engine in order, by step
  logic [STEP_TAGS-1:0] row_proj;
  logic [STEP_TAGS-1:0][DIM_W-1:0] row_unit;
  logic [STEP_TAGS-1:0][1:0] row_gate;
  logic [STEP_TAGS-1:0][ROW_W-1:0] row_count;
  logic [STEP_TAGS-1:0] final_taken;
  logic [TAG_W-1:0] tag;
  row_meta_t expect_meta;
  phase_e expect_phase;
  logic [1:0] last_gate;
  logic [DIM_W-1:0] units;
  logic [ROW_W+1:0] engine_rows;
  logic final_row;

  assign tag = group.tag;

  always_comb begin
    case (ltype[tag])
      LT_LSTM, LT_PLSTM: last_gate = 2'd3;
      LT_GRU: last_gate = 2'd2;
      default: last_gate = 2'd0;
    endcase
    if (row_proj[tag]) begin
      last_gate = 2'd0;
    end
    units = row_proj[tag] ? proj_units[tag] : gate_units[tag];
    engine_rows = (ROW_W + 2)'((32'(units) + 1 - ENGINE) / 2 * (32'(last_gate) + 1));
    expect_meta.tag = tag;
    expect_phase = row_proj[tag] ? PH_PROJ : PH_GATE;
    expect_meta.kind = row_proj[tag] ? RK_PROJ : ((ltype[tag] == LT_FC) ? RK_FC : RK_GATE);
    expect_meta.gate = row_gate[tag];
    expect_meta.index = ROW_W'(row_unit[tag]);
    expect_meta.last = (row_gate[tag] == last_gate) && (32'(row_unit[tag]) + 2 >= 32'(units));
    final_row = expect_meta.last && (row_proj[tag] || !engine_has_units(proj_units[tag], ENGINE));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_taken <= '0;
    end else begin
      if (in_take && group.eor) begin
        row_count[tag] <= row_count[tag] + 1'b1;
        if (row_gate[tag] == last_gate) begin
          row_gate[tag] <= '0;
          row_unit[tag] <= row_unit[tag] + DIM_W'(2);
        end else begin
          row_gate[tag] <= row_gate[tag] + 1'b1;
        end
        if (expect_meta.last) begin
          row_proj[tag]  <= 1'b1;
          row_count[tag] <= '0;
          row_gate[tag]  <= '0;
          row_unit[tag]  <= DIM_W'(ENGINE);
        end
        if (final_row) begin
          final_taken[tag] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        row_proj[cmd.tag] <= !engine_has_units(phase_units(cmd.ltype, cmd.cells, cmd.proj,
                                                           PH_GATE), ENGINE);
        row_unit[cmd.tag] <= DIM_W'(ENGINE);
        row_gate[cmd.tag] <= '0;
        row_count[cmd.tag] <= '0;
        final_taken[cmd.tag] <= !engine_has_units(phase_units(cmd.ltype, cmd.cells, cmd.proj,
                                                              PH_GATE), ENGINE) &&
            !engine_has_units(phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ), ENGINE);
      end
    end
  end

  // A failed or killed step is dropped from the queue in the cycle after its stop, so
  // no group of it reaches the engine from then until its tag comes back
  logic [STEP_TAGS-1:0] dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (entry_stop[s]) begin
          dropped[entry_tag[s]] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        dropped[cmd.tag] <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_in_same_row :
  assert property (in_take && !group.sor |->
      in_open && group.tag == in_tag && group.phase == in_phase && group.row == in_meta);
  a_in_count :
  assert property (in_take |-> in_next <= in_groups);
  a_in_eor :
  assert property (in_take |-> group.eor == (in_next == in_groups));
  a_in_order :
  assert property (in_take |-> !final_taken[tag] && group.row == expect_meta &&
      group.phase == expect_phase);
  a_in_phase_rows :
  assert property (in_take && group.eor && expect_meta.last |->
      32'(row_count[tag]) + 1 == 32'(engine_rows));
  a_in_dropped :
  assert property (in_take |-> !dropped[tag]);
  a_in_all :
  assert property (done_valid && done_status == ST_OK |-> final_taken[done_tag]);

endmodule

bind bnp_wdec bnp_wdec_rows_sva #(
    .ENGINE(0)
) u_rows_sva0 (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (step.cmd_valid && step.cmd_ready),
    .cmd        (step.cmd),
    .grp_valid  (grp[0].valid),
    .grp_ready  (grp[0].ready),
    .group      (grp[0].group),
    .done_valid (step.done_valid),
    .done_tag   (step.done_tag),
    .done_status(step.done_status),
    .entry_stop (stop),
    .entry_tag  (entry_tag)
);

bind bnp_wdec bnp_wdec_rows_sva #(
    .ENGINE(1)
) u_rows_sva1 (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (step.cmd_valid && step.cmd_ready),
    .cmd        (step.cmd),
    .grp_valid  (grp[1].valid),
    .grp_ready  (grp[1].ready),
    .group      (grp[1].group),
    .done_valid (step.done_valid),
    .done_tag   (step.done_tag),
    .done_status(step.done_status),
    .entry_stop (stop),
    .entry_tag  (entry_tag)
);
