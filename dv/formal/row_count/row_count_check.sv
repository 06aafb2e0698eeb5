// Every row the weight decoder hands to the MAC array, and every row the array
// accumulates and sends on, holds exactly K / LANES groups of one row, and each step's
// rows leave the array once each and in order
module row_count_check
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,

    input logic      cmd_valid,
    input step_cmd_t cmd,

    // Groups taken by the array
    input logic    grp_valid,
    input logic    grp_ready,
    input wgroup_t group,

    // Groups at the accumulate stage
    input logic             acc_valid,
    input logic [TAG_W-1:0] acc_tag,
    input logic             acc_sor,
    input logic             acc_eor,
    input row_meta_t        acc_meta,

    // Rows taken from the array
    input logic      row_valid,
    input logic      row_ready,
    input row_meta_t row_meta,

    // Step reports
    input logic             wdec_done,
    input logic [TAG_W-1:0] wdec_done_tag,
    input status_e          wdec_status,
    input logic             mac_done,
    input logic [TAG_W-1:0] mac_done_tag,
    input status_e          mac_status
);

  // Step fields by tag
  layer_type_e [STEP_TAGS-1:0] ltype;
  logic [STEP_TAGS-1:0][K_W-1:0] gate_groups;
  logic [STEP_TAGS-1:0][K_W-1:0] proj_groups;
  logic [STEP_TAGS-1:0][ROW_W-1:0] gate_rows;
  logic [STEP_TAGS-1:0][ROW_W-1:0] proj_rows;
  logic [STEP_TAGS-1:0][ROW_W-1:0] cells;

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      ltype[cmd.tag] <= cmd.ltype;
      gate_groups[cmd.tag] <= (cmd.k_x + cmd.k_h) >> LANE_W;
      proj_groups[cmd.tag] <= cmd.k_p >> LANE_W;
      gate_rows[cmd.tag] <= cmd.gate_rows;
      proj_rows[cmd.tag] <= ROW_W'(cmd.proj);
      cells[cmd.tag] <= ROW_W'(cmd.cells);
    end
  end

  function automatic logic [K_W-1:0] row_groups(input logic [TAG_W-1:0] tag,
                                                input logic proj);
    return proj ? proj_groups[tag] : gate_groups[tag];
  endfunction

  // Group runs at the array input
  logic in_valid;
  logic in_open;
  logic [TAG_W-1:0] in_tag;
  phase_e in_phase;
  row_meta_t in_meta;
  logic [K_W-1:0] in_count;
  logic [K_W-1:0] in_next;
  logic in_take;
  logic [STEP_TAGS-1:0] in_final;

  assign in_take = grp_valid && grp_ready;
  assign in_next = group.sor ? K_W'(1) : in_count + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_open <= 1'b0;
      in_count <= '0;
      in_final <= '0;
    end else begin
      if (in_take) begin
        in_valid <= 1'b1;
        in_open <= !group.eor;
        in_tag <= group.tag;
        in_phase <= group.phase;
        in_meta <= group.row;
        in_count <= in_next;
        if (group.eor && group.row.last &&
            ((group.phase == PH_PROJ) || (ltype[group.tag] != LT_PLSTM))) begin
          in_final[group.tag] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        in_final[cmd.tag] <= 1'b0;
        // a run left open by a killed step ends when its tag is reused
        if (cmd.tag == (in_take ? group.tag : in_tag)) begin
          in_valid <= 1'b0;
          in_open <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (live && in_take) begin
      a_in_tag : assert (group.row.tag == group.tag);
      if (!group.sor) begin
        a_in_same_row : assert (in_open && (group.tag == in_tag) && (group.phase == in_phase) &&
            (group.row == in_meta));
      end
      a_in_count : assert (in_next <= row_groups(group.tag, group.phase == PH_PROJ));
      a_in_eor : assert (group.eor == (in_next == row_groups(group.tag, group.phase == PH_PROJ)));
    end
    if (live && wdec_done && (wdec_status == ST_OK)) begin
      a_in_all : assert (in_final[wdec_done_tag]);
    end
  end

  // Group runs at the accumulate stage
  logic acc_open;
  logic [TAG_W-1:0] run_tag;
  row_meta_t run_meta;
  logic [K_W-1:0] acc_count;
  logic [K_W-1:0] acc_next;
  logic acc_proj;

  assign acc_next = acc_sor ? K_W'(1) : acc_count + 1'b1;
  assign acc_proj = acc_meta.kind == RK_PROJ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_open <= 1'b0;
      acc_count <= '0;
    end else begin
      if (acc_valid) begin
        acc_open <= !acc_eor;
        run_tag <= acc_tag;
        run_meta <= acc_meta;
        acc_count <= acc_next;
      end
      if (cmd_valid && (cmd.tag == (acc_valid ? acc_tag : run_tag))) begin
        acc_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (live && acc_valid) begin
      if (!acc_sor) begin
        a_acc_same_row : assert (acc_open && (acc_tag == run_tag) && (acc_meta == run_meta));
      end
      a_acc_count : assert (acc_next <= row_groups(acc_tag, acc_proj));
      a_acc_eor : assert (acc_eor == (acc_next == row_groups(acc_tag, acc_proj)));
    end
  end

  // Rows leaving the array, in order, each once
  logic [STEP_TAGS-1:0] out_proj;
  logic [STEP_TAGS-1:0][1:0] out_gate;
  logic [STEP_TAGS-1:0][ROW_W-1:0] out_index;
  logic [STEP_TAGS-1:0] out_done;
  logic out_take;
  logic [TAG_W-1:0] out_tag;
  row_meta_t expect_meta;
  logic [1:0] last_gate;
  logic expect_final;

  assign out_take = row_valid && row_ready;
  assign out_tag  = row_meta.tag;

  always_comb begin
    case (ltype[out_tag])
      LT_LSTM, LT_PLSTM: last_gate = 2'd3;
      LT_GRU: last_gate = 2'd2;
      default: last_gate = 2'd0;
    endcase
    expect_meta.tag = out_tag;
    expect_meta.gate = out_gate[out_tag];
    expect_meta.index = out_index[out_tag];
    if (out_proj[out_tag]) begin
      expect_meta.kind = RK_PROJ;
      expect_meta.last = out_index[out_tag] == proj_rows[out_tag] - 1'b1;
    end else if (ltype[out_tag] == LT_FC) begin
      expect_meta.kind = RK_FC;
      expect_meta.last = out_index[out_tag] == gate_rows[out_tag] - 1'b1;
    end else begin
      expect_meta.kind = RK_GATE;
      expect_meta.last = (out_index[out_tag] == cells[out_tag] - 1'b1) &&
          (out_gate[out_tag] == last_gate);
    end
    expect_final = expect_meta.last && (out_proj[out_tag] || (ltype[out_tag] != LT_PLSTM));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_done <= '0;
    end else begin
      if (out_take) begin
        if (expect_final) begin
          out_done[out_tag] <= 1'b1;
        end else if (expect_meta.last) begin
          out_proj[out_tag]  <= 1'b1;
          out_gate[out_tag]  <= '0;
          out_index[out_tag] <= '0;
        end else if (!out_proj[out_tag] && (out_gate[out_tag] != last_gate)) begin
          out_gate[out_tag] <= out_gate[out_tag] + 1'b1;
        end else begin
          out_gate[out_tag]  <= '0;
          out_index[out_tag] <= out_index[out_tag] + 1'b1;
        end
      end
      if (cmd_valid) begin
        out_proj[cmd.tag]  <= 1'b0;
        out_gate[cmd.tag]  <= '0;
        out_index[cmd.tag] <= '0;
        out_done[cmd.tag]  <= 1'b0;
      end
    end
  end

  always_comb begin
    if (live && out_take) begin
      a_out_once : assert (!out_done[out_tag]);
      a_out_order : assert (row_meta == expect_meta);
    end
    if (live && mac_done && (mac_status == ST_OK)) begin
      a_out_all : assert (out_done[mac_done_tag]);
    end
  end

endmodule
