// Group unpacker of the weight decoder. It walks the rows of each queued step's
// matrices, cuts one group per cycle out of the oldest buffered beat, checks it against
// the row format and holds it for the MAC array. A stopped step is skipped whole, and
// its groups in the check and output stages are dropped.
module bnp_wdec_unpack
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue entries
    input logic [1:0] valid,
    input logic head,
    input entry_t [1:0] entry,
    input logic [1:0][TAG_W-1:0] entry_tag,
    input logic [1:0] unpacked,
    input logic [1:0] drop,
    input logic [1:0] stop,

    // Oldest buffered beat and the bias of the current row
    input logic beat_valid,
    input logic [AXI_DATA_W-1:0] beat_data,
    output logic beat_pop,
    input logic [1:0] bias_ready,
    input logic [2*ACC_W-1:0] bias_word,

    // Progress
    output logic extract,
    output logic un_index,
    output logic un_eor,
    output logic un_matrix_end,
    output logic un_step_end,
    output logic skip,
    output logic skip_index,
    output logic chk_valid,
    output logic chk_error,
    output logic chk_index,
    output logic out_valid,
    output logic out_index,
    output logic out_final,

    bnp_wgrp_if.source grp
);

  localparam int W8_GROUP_W = LANES * W8_ENTRY_W;
  localparam int W4_GROUP_W = LANES * W4_ENTRY_W;
  localparam int W4_FLAG_LSB = AXI_DATA_W - W4_FLAG_BITS;
  localparam int GPB_W = $clog2(W4_GROUPS_PER_BEAT + 1);
  localparam int GIR_W = K_W;
  localparam int HLIM_W = DIM_W + 1;
  localparam logic [AXI_DATA_W-1:0] W4_RESERVED =
      {AXI_DATA_W{1'b1}} << (W4_FLAG_LSB + W4_GROUPS_PER_BEAT);

  typedef enum logic [1:0] {
    UN_IDLE,
    UN_SETUP,
    UN_RUN
  } unpack_state_e;

  // Unpacked group before its checks
  typedef struct packed {
    logic index;
    logic final_group;
    logic flag;
    logic reserved;
    logic [DIM_W-1:0] x_limit;
    logic [DIM_W-1:0] h_first;
    logic [HLIM_W-1:0] h_limit;
    wgroup_t group;
  } check_t;

  // Unpacker
  unpack_state_e un_state;
  logic un_matrix;
  logic un_pick_valid;
  logic un_pick;
  logic un_active;
  wfmt_e un_fmt;
  row_kind_e un_kind;
  logic un_final_matrix;
  logic [ROW_W-1:0] un_row;
  logic [ROW_W-1:0] un_last_row;
  logic [1:0] un_gate;
  logic [1:0] un_last_gate;
  logic [ROW_W-1:0] un_cell;
  logic [GIR_W-1:0] un_in_row;
  logic [GIR_W-1:0] un_row_groups;
  logic [GIR_W-1:0] un_x_groups;
  logic [GPB_W-1:0] un_in_beat;
  logic [DIM_W-1:0] un_x_limit;
  logic [DIM_W-1:0] un_h_first;
  logic [HLIM_W-1:0] un_h_limit;
  logic un_beat_end;
  logic [GPB_W-1:0] un_beat_groups;
  logic [W8_GROUP_W-1:0] raw8;
  logic [W4_GROUP_W-1:0] raw4;
  check_t extracted;

  // Check stage and output register
  check_t chk;
  logic chk_free;
  logic [LANES-1:0] col_bad;
  wgroup_t out_group;
  logic out_free;
  logic out_load;

  // Unpacker entry, skipping a stopped step whole
  always_comb begin
    un_pick_valid = 1'b0;
    un_pick = head;
    if (valid[head] && !unpacked[head]) begin
      un_pick_valid = 1'b1;
    end else if (valid[!head] && !unpacked[!head]) begin
      un_pick_valid = 1'b1;
      un_pick = !head;
    end
    un_active = (un_state == UN_IDLE) ? un_pick : un_index;
    skip = ((un_state != UN_IDLE) || un_pick_valid) && drop[un_active];
    skip_index = un_active;
  end

  // Group extraction
  assign un_beat_groups = (un_fmt == WF_INT4) ? GPB_W'(W4_GROUPS_PER_BEAT) :
      GPB_W'(W8_GROUPS_PER_BEAT);
  assign un_eor = (un_in_row + 1'b1) == un_row_groups;
  assign un_matrix_end = un_eor && (un_row == un_last_row);
  assign un_beat_end = ((un_in_beat + 1'b1) == un_beat_groups) || un_matrix_end;
  assign extract = (un_state == UN_RUN) && !stop[un_index] && beat_valid && chk_free &&
      (!un_eor || bias_ready[un_index]);
  assign beat_pop = extract && un_beat_end;

  always_comb begin
    raw8 = '0;
    raw4 = '0;
    for (int g = 0; g < W8_GROUPS_PER_BEAT; g++) begin
      if (un_in_beat == GPB_W'(g)) begin
        raw8 = beat_data[g*W8_GROUP_W+:W8_GROUP_W];
      end
    end
    for (int g = 0; g < W4_GROUPS_PER_BEAT; g++) begin
      if (un_in_beat == GPB_W'(g)) begin
        raw4 = beat_data[g*W4_GROUP_W+:W4_GROUP_W];
      end
    end

    extracted = '0;
    extracted.index = un_index;
    extracted.final_group = un_matrix_end && un_final_matrix;
    extracted.x_limit = un_x_limit;
    extracted.h_first = un_h_first;
    extracted.h_limit = un_h_limit;
    if (un_fmt == WF_INT4) begin
      extracted.flag = beat_data[W4_FLAG_LSB+32'(un_in_beat)];
      extracted.reserved = |(beat_data & W4_RESERVED);
      for (int j = 0; j < LANES; j++) begin
        extracted.group.weight[j] = W8_W'($signed(raw4[j*W4_ENTRY_W+:W4_W]));
        extracted.group.offset[j] = raw4[j*W4_ENTRY_W+W4_W+:OFFSET_W];
      end
    end else begin
      extracted.flag = raw8[15];
      for (int j = 0; j < LANES; j++) begin
        extracted.group.weight[j] = raw8[j*W8_ENTRY_W+:W8_W];
        extracted.group.offset[j] = raw8[j*W8_ENTRY_W+W8_W+:OFFSET_W];
        if (raw8[j*W8_ENTRY_W+14] || ((j != 0) && raw8[j*W8_ENTRY_W+15])) begin
          extracted.reserved = 1'b1;
        end
      end
    end

    extracted.group.tag = entry_tag[un_index];
    extracted.group.phase = un_matrix ? PH_PROJ : PH_GATE;
    extracted.group.part = (un_matrix || (un_in_row < un_x_groups)) ? PART_X : PART_H;
    extracted.group.sor = un_in_row == '0;
    extracted.group.eor = un_eor;
    extracted.group.row.tag = entry_tag[un_index];
    extracted.group.row.kind = un_kind;
    extracted.group.row.gate = un_gate;
    extracted.group.row.index = (un_kind == RK_GATE) ? un_cell : un_row;
    extracted.group.row.last = un_row == un_last_row;
    if (un_eor) begin
      extracted.group.bias_x = bias_word[ACC_W-1:0];
      extracted.group.bias_h = bias_word[2*ACC_W-1:ACC_W];
    end
  end

  // Unpacker state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      un_state <= UN_IDLE;
      un_index <= 1'b0;
      un_matrix <= 1'b0;
      un_fmt <= WF_INT8;
      un_kind <= RK_GATE;
      un_final_matrix <= 1'b0;
      un_row <= '0;
      un_last_row <= '0;
      un_gate <= '0;
      un_last_gate <= '0;
      un_cell <= '0;
      un_in_row <= '0;
      un_row_groups <= '0;
      un_x_groups <= '0;
      un_in_beat <= '0;
      un_x_limit <= '0;
      un_h_first <= '0;
      un_h_limit <= '0;
    end else if (skip) begin
      un_state <= UN_IDLE;
    end else begin
      case (un_state)
        UN_IDLE: begin
          if (un_pick_valid) begin
            un_index  <= un_pick;
            un_matrix <= 1'b0;
            un_state  <= UN_SETUP;
          end
        end

        UN_SETUP: begin
          un_row <= '0;
          un_gate <= '0;
          un_cell <= '0;
          un_in_row <= '0;
          un_in_beat <= '0;
          un_h_first <= entry[un_index].in_width;
          un_h_limit <= HLIM_W'(entry[un_index].in_width) + HLIM_W'(entry[un_index].rec_width);
          if (un_matrix) begin
            un_fmt <= entry[un_index].proj_fmt;
            un_kind <= RK_PROJ;
            un_final_matrix <= 1'b1;
            un_last_row <= ROW_W'(entry[un_index].proj) - 1'b1;
            un_last_gate <= 2'd0;
            un_row_groups <= entry[un_index].k_p >> LANE_W;
            un_x_groups <= entry[un_index].k_p >> LANE_W;
            un_x_limit <= entry[un_index].cells;
          end else begin
            un_fmt <= entry[un_index].gate_fmt;
            un_kind <= (entry[un_index].ltype == LT_FC) ? RK_FC : RK_GATE;
            un_final_matrix <= entry[un_index].ltype != LT_PLSTM;
            un_last_row <= entry[un_index].gate_rows - 1'b1;
            case (entry[un_index].ltype)
              LT_LSTM, LT_PLSTM: un_last_gate <= 2'd3;
              LT_GRU: un_last_gate <= 2'd2;
              default: un_last_gate <= 2'd0;
            endcase
            un_row_groups <= entry[un_index].gate_groups;
            un_x_groups <= entry[un_index].k_x >> LANE_W;
            un_x_limit <= entry[un_index].in_width;
          end
          un_state <= UN_RUN;
        end

        UN_RUN: begin
          if (extract) begin
            un_in_beat <= un_beat_end ? '0 : un_in_beat + 1'b1;
            if (un_eor) begin
              un_in_row <= '0;
              un_row <= un_row + 1'b1;
              if (un_gate == un_last_gate) begin
                un_gate <= '0;
                un_cell <= un_cell + 1'b1;
              end else begin
                un_gate <= un_gate + 1'b1;
              end
            end else begin
              un_in_row <= un_in_row + 1'b1;
            end
            if (un_matrix_end) begin
              if (!un_final_matrix) begin
                un_matrix <= 1'b1;
                un_state  <= UN_SETUP;
              end else begin
                un_state <= UN_IDLE;
              end
            end
          end
        end

        // Unreachable, because reset and every arm load one of the three named states
        // verilator coverage_off
        default: un_state <= UN_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // Row format checks
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [HLIM_W-1:0] column;
      column = HLIM_W'({chk.group.offset[j], LANE_W'(j)});
      if (chk.group.part == PART_X) begin
        col_bad[j] = column >= HLIM_W'(chk.x_limit);
      end else begin
        col_bad[j] = (column < HLIM_W'(chk.h_first)) || (column >= chk.h_limit);
      end
    end
    chk_error = (chk.flag != chk.group.eor) || chk.reserved || (|col_bad);
  end

  assign out_free = !out_valid || grp.ready || stop[out_index];
  assign out_load = chk_valid && !chk_error && !stop[chk.index] && out_free;
  assign chk_free = !chk_valid || out_free || chk_error || stop[chk.index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_valid <= 1'b0;
      out_valid <= 1'b0;
      out_index <= 1'b0;
      out_final <= 1'b0;
    end else begin
      if (chk_free) begin
        chk_valid <= extract;
      end
      if (out_load) begin
        out_valid <= 1'b1;
        out_index <= chk.index;
        out_final <= chk.final_group;
      end else if (out_free) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chk_free && extract) begin
      chk <= extracted;
    end
    if (out_load) begin
      out_group <= chk.group;
    end
  end

  assign grp.valid   = out_valid;
  assign grp.group   = out_group;

  assign un_step_end = extract && un_matrix_end && un_final_matrix;
  assign chk_index   = chk.index;

endmodule
