// Row counts at the weight decoder's output: every row handed to the MAC array holds
// exactly K / LANES groups of one row, a row of a failed or killed step may stop short
// but never ends early or late, and a step reported OK has handed over its final row
module bnp_wdec_rows_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      cmd_valid,
    input step_cmd_t cmd,

    input logic    grp_valid,
    input logic    grp_ready,
    input wgroup_t group,

    input logic                done_valid,
    input logic    [TAG_W-1:0] done_tag,
    input status_e             done_status
);

  layer_type_e [STEP_TAGS-1:0] ltype;
  logic [STEP_TAGS-1:0][K_W-1:0] gate_groups;
  logic [STEP_TAGS-1:0][K_W-1:0] proj_groups;
  logic [STEP_TAGS-1:0][ROW_W-1:0] gate_rows;
  logic [STEP_TAGS-1:0][ROW_W-1:0] proj_rows;

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      ltype[cmd.tag] <= cmd.ltype;
      gate_groups[cmd.tag] <= (cmd.k_x + cmd.k_h) >> LANE_W;
      proj_groups[cmd.tag] <= cmd.k_p >> LANE_W;
      gate_rows[cmd.tag] <= cmd.gate_rows;
      proj_rows[cmd.tag] <= ROW_W'(cmd.proj);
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
  logic [STEP_TAGS-1:0] in_final;

  assign in_take   = grp_valid && grp_ready;
  assign in_next   = group.sor ? K_W'(1) : in_count + 1'b1;
  assign in_groups = (group.phase == PH_PROJ) ? proj_groups[group.tag] : gate_groups[group.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open  <= 1'b0;
      in_count <= '0;
      in_final <= '0;
    end else begin
      if (in_take) begin
        in_open  <= !group.eor;
        in_tag   <= group.tag;
        in_phase <= group.phase;
        in_meta  <= group.row;
        in_count <= in_next;
        if (group.eor && group.row.last &&
            ((group.phase == PH_PROJ) || (ltype[group.tag] != LT_PLSTM))) begin
          in_final[group.tag] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        in_final[cmd.tag] <= 1'b0;
      end
    end
  end

  // Rows in order, by step
  logic [STEP_TAGS-1:0] row_proj;
  logic [STEP_TAGS-1:0][ROW_W-1:0] row_count;
  logic [STEP_TAGS-1:0][1:0] row_gate;
  logic [STEP_TAGS-1:0][ROW_W-1:0] row_cell;
  logic [TAG_W-1:0] tag;
  row_meta_t expect_meta;
  phase_e expect_phase;
  logic [1:0] last_gate;

  assign tag = group.tag;

  always_comb begin
    case (ltype[tag])
      LT_LSTM, LT_PLSTM: last_gate = 2'd3;
      LT_GRU: last_gate = 2'd2;
      default: last_gate = 2'd0;
    endcase
    expect_meta.tag = tag;
    expect_phase = row_proj[tag] ? PH_PROJ : PH_GATE;
    if (row_proj[tag]) begin
      expect_meta.kind  = RK_PROJ;
      expect_meta.gate  = '0;
      expect_meta.index = row_count[tag];
      expect_meta.last  = row_count[tag] == proj_rows[tag] - 1'b1;
    end else begin
      expect_meta.kind  = (ltype[tag] == LT_FC) ? RK_FC : RK_GATE;
      expect_meta.gate  = row_gate[tag];
      expect_meta.index = (ltype[tag] == LT_FC) ? row_count[tag] : row_cell[tag];
      expect_meta.last  = row_count[tag] == gate_rows[tag] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && group.eor) begin
      row_count[tag] <= row_count[tag] + 1'b1;
      if (row_gate[tag] == last_gate) begin
        row_gate[tag] <= '0;
        row_cell[tag] <= row_cell[tag] + 1'b1;
      end else begin
        row_gate[tag] <= row_gate[tag] + 1'b1;
      end
      if (expect_meta.last && !row_proj[tag]) begin
        row_proj[tag]  <= 1'b1;
        row_count[tag] <= '0;
        row_gate[tag]  <= '0;
        row_cell[tag]  <= '0;
      end
    end
    if (cmd_valid) begin
      row_proj[cmd.tag]  <= 1'b0;
      row_count[cmd.tag] <= '0;
      row_gate[cmd.tag]  <= '0;
      row_cell[cmd.tag]  <= '0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_in_same_row :
  assert property (in_take && !group.sor |->
      in_open && group.tag == in_tag && group.phase == in_phase && group.row == in_meta);
  a_in_count :
  assert property (in_take |-> in_next <= in_groups);
  a_in_eor :
  assert property (in_take |-> group.eor == (in_next == in_groups));
  a_in_order :
  assert property (in_take |-> group.row == expect_meta && group.phase == expect_phase);
  a_in_all :
  assert property (done_valid && done_status == ST_OK |-> in_final[done_tag]);

endmodule

bind bnp_wdec bnp_wdec_rows_sva u_rows_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (step.cmd_valid && step.cmd_ready),
    .cmd        (step.cmd),
    .grp_valid  (grp.valid),
    .grp_ready  (grp.ready),
    .group      (grp.group),
    .done_valid (step.done_valid),
    .done_tag   (step.done_tag),
    .done_status(step.done_status)
);
