// Group unpacker of the weight decoder. It walks the rows of each queued step's
// matrices and cuts up to two groups a cycle out of a window of the two oldest
// buffered beats, so an INT4 beat's last group pairs with the next beat's first. Each
// pair is checked against the row format in one stage and then written into the group
// queue of each group's engine, which is the parity of its unit (a cell of a gate
// matrix, a row of an FC or projection matrix). A stopped step is skipped whole, and
// its pair in the check stage is dropped.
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

    // Two oldest buffered beats and the two oldest bias beats read ahead
    input logic [1:0] beat_valid,
    input logic [1:0][AXI_DATA_W-1:0] beat_data,
    output logic beat_pop,
    input logic [1:0] bias_one,
    input logic [1:0] bias_two,
    input logic [1:0][AXI_DATA_W-1:0] bias_data,
    output logic bias_release,

    // Progress
    output logic un_index,
    output logic un_step_end,
    output logic skip,
    output logic skip_index,
    output logic chk_valid,
    output logic chk_error,
    output logic chk_index,

    // Group queues
    input logic [ENGINES-1:0] room,
    output logic [ENGINES-1:0][1:0] push,
    output wgroup_t [ENGINES-1:0][1:0] push_group
);

  localparam int W8_GROUP_W = LANES * W8_ENTRY_W;
  localparam int W4_GROUP_W = LANES * W4_ENTRY_W;
  localparam int W4_FLAG_LSB = AXI_DATA_W - W4_FLAG_BITS;
  localparam int GPB_W = $clog2(W4_GROUPS_PER_BEAT + 2);
  localparam int GIR_W = K_W;
  localparam int HLIM_W = DIM_W + 1;
  localparam int BSLOT_W = $clog2(BIAS_ROWS_PER_BEAT);
  localparam logic [AXI_DATA_W-1:0] W4_RESERVED =
      {AXI_DATA_W{1'b1}} << (W4_FLAG_LSB + W4_GROUPS_PER_BEAT);

  typedef enum logic [1:0] {
    UN_IDLE,
    UN_SETUP,
    UN_RUN
  } unpack_state_e;

  // Place of one group in its matrix
  typedef struct packed {
    logic [GIR_W-1:0] in_row;
    logic [ROW_W-1:0] row;
    logic [1:0] gate;
    logic [ROW_W-1:0] unit_index;
  } place_t;

  // Group as cut from its beat, before its checks
  typedef struct packed {
    logic flag;
    logic reserved;
    logic engine;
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
  place_t un_place;
  logic [ROW_W-1:0] un_last_row;
  logic [1:0] un_last_gate;
  logic [ROW_W-1:0] un_tail;
  logic [GIR_W-1:0] un_row_groups;
  logic [GIR_W-1:0] un_x_groups;
  logic [GPB_W-1:0] un_in_beat;
  logic [DIM_W-1:0] un_x_limit;
  logic [DIM_W-1:0] un_h_first;
  logic [HLIM_W-1:0] un_h_limit;
  logic [GPB_W-1:0] un_beat_groups;
  logic [BSLOT_W-1:0] bias_slot;

  // The pair of this cycle
  place_t [1:0] place;
  place_t place_after;
  logic [1:0] eor;
  logic [1:0] unit_end;
  logic [1:0] matrix_end;
  logic [1:0][BSLOT_W-1:0] slot;
  logic [1:0] slot_beat;
  logic [1:0] release_at;
  logic straddle;
  logic extract;
  logic pair;
  logic [GPB_W-1:0] beat_next;
  check_t [1:0] cut;

  // Check stage
  logic [1:0] chk_live;
  check_t [1:0] chk;
  logic chk_pick;
  logic [DIM_W-1:0] chk_x_limit;
  logic [DIM_W-1:0] chk_h_first;
  logic [HLIM_W-1:0] chk_h_limit;
  logic [1:0] chk_bad;
  logic chk_free;
  logic room_ok;
  logic chk_write;
  logic [1:0] write;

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

  // First group of the pair, then the second one, then the place after the pair
  function automatic place_t advance(input place_t from, input logic row_end,
                                     input logic ends_unit);
    place_t result;
    result = from;
    if (row_end) begin
      result.in_row = '0;
      result.row = from.row + 1'b1;
      result.gate = ends_unit ? '0 : from.gate + 1'b1;
      result.unit_index = from.unit_index + ROW_W'(ends_unit);
    end else begin
      result.in_row = from.in_row + 1'b1;
    end
    return result;
  endfunction

  assign un_beat_groups = (un_fmt == WF_INT4) ? GPB_W'(W4_GROUPS_PER_BEAT) :
      GPB_W'(W8_GROUPS_PER_BEAT);

  always_comb begin
    place[0] = un_place;
    eor[0] = (un_place.in_row + 1'b1) == un_row_groups;
    unit_end[0] = un_place.gate == un_last_gate;
    matrix_end[0] = eor[0] && (un_place.row == un_last_row);
    place[1] = advance(place[0], eor[0], unit_end[0]);
    eor[1] = (place[1].in_row + 1'b1) == un_row_groups;
    unit_end[1] = place[1].gate == un_last_gate;
    matrix_end[1] = eor[1] && (place[1].row == un_last_row);

    // Bias rows, the second one possibly in the next bias beat
    slot[0] = bias_slot;
    slot_beat[0] = 1'b0;
    slot[1] = bias_slot + BSLOT_W'(eor[0]);
    slot_beat[1] = eor[0] && (bias_slot == '1);
    release_at[0] = eor[0] && ((slot[0] == '1) || matrix_end[0]);
    release_at[1] = eor[1] && (slot[1] == '1);

    straddle = (un_in_beat + 1'b1) == un_beat_groups;
  end

  // The second group never ends the matrix, so a pair pops at most one beat and
  // releases at most one bias beat
  assign extract = (un_state == UN_RUN) && !stop[un_index] && beat_valid[0] && chk_free &&
      (!eor[0] || bias_one[un_index]);
  assign pair = extract && !matrix_end[0] && !matrix_end[1] && (!straddle || beat_valid[1]) &&
      (!eor[1] || (slot_beat[1] ? bias_two[un_index] : bias_one[un_index]));
  assign beat_next = un_in_beat + 1'b1 + GPB_W'(pair);
  assign beat_pop = extract && (matrix_end[0] || (beat_next >= un_beat_groups));
  assign bias_release = (extract && release_at[0]) || (pair && release_at[1]);
  assign place_after = pair ? advance(place[1], eor[1], unit_end[1]) : place[1];

  // Cut a group out of the beat window
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      logic from_next;
      logic [GPB_W-1:0] position;
      logic [AXI_DATA_W-1:0] data;
      logic [W8_GROUP_W-1:0] raw8;
      logic [W4_GROUP_W-1:0] raw4;
      from_next = (g == 1) && straddle;
      position = from_next ? '0 : un_in_beat + GPB_W'(g);
      data = beat_data[from_next];
      raw8 = '0;
      raw4 = '0;
      for (int p = 0; p < W8_GROUPS_PER_BEAT; p++) begin
        if (position == GPB_W'(p)) begin
          raw8 = data[p*W8_GROUP_W+:W8_GROUP_W];
        end
      end
      for (int p = 0; p < W4_GROUPS_PER_BEAT; p++) begin
        if (position == GPB_W'(p)) begin
          raw4 = data[p*W4_GROUP_W+:W4_GROUP_W];
        end
      end

      cut[g] = '0;
      if (un_fmt == WF_INT4) begin
        cut[g].flag = data[W4_FLAG_LSB+32'(position)];
        cut[g].reserved = |(data & W4_RESERVED);
        for (int j = 0; j < LANES; j++) begin
          cut[g].group.weight[j] = W8_W'($signed(raw4[j*W4_ENTRY_W+:W4_W]));
          cut[g].group.offset[j] = raw4[j*W4_ENTRY_W+W4_W+:OFFSET_W];
        end
      end else begin
        cut[g].flag = raw8[15];
        for (int j = 0; j < LANES; j++) begin
          cut[g].group.weight[j] = raw8[j*W8_ENTRY_W+:W8_W];
          cut[g].group.offset[j] = raw8[j*W8_ENTRY_W+W8_W+:OFFSET_W];
          if (raw8[j*W8_ENTRY_W+14] || ((j != 0) && raw8[j*W8_ENTRY_W+15])) begin
            cut[g].reserved = 1'b1;
          end
        end
      end

      // A cell counts rows where the unit is one row, so it is the unit index throughout
      cut[g].engine = place[g].unit_index[0];
      cut[g].group.tag = entry_tag[un_index];
      cut[g].group.phase = un_matrix ? PH_PROJ : PH_GATE;
      cut[g].group.part = (un_matrix || (place[g].in_row < un_x_groups)) ? PART_X : PART_H;
      cut[g].group.sor = place[g].in_row == '0;
      cut[g].group.eor = eor[g];
      cut[g].group.row.tag = entry_tag[un_index];
      cut[g].group.row.kind = un_kind;
      cut[g].group.row.gate = place[g].gate;
      cut[g].group.row.index = (un_kind == RK_GATE) ? place[g].unit_index : place[g].row;
      cut[g].group.row.last = unit_end[g] && (place[g].unit_index >= un_tail);
      if (eor[g]) begin
        {cut[g].group.bias_h, cut[g].group.bias_x} =
            bias_data[slot_beat[g]][32'(slot[g])*2*ACC_W+:2*ACC_W];
      end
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
      un_place <= '0;
      un_last_row <= '0;
      un_last_gate <= '0;
      un_tail <= '0;
      un_row_groups <= '0;
      un_x_groups <= '0;
      un_in_beat <= '0;
      un_x_limit <= '0;
      un_h_first <= '0;
      un_h_limit <= '0;
      bias_slot <= '0;
    end else if (skip) begin
      un_state  <= UN_IDLE;
      bias_slot <= '0;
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
          logic [DIM_W-1:0] units;
          un_place <= '0;
          un_in_beat <= '0;
          bias_slot <= '0;
          un_h_first <= entry[un_index].in_width;
          un_h_limit <= HLIM_W'(entry[un_index].in_width) + HLIM_W'(entry[un_index].rec_width);
          units = un_matrix ? entry[un_index].proj : entry[un_index].cells;
          un_tail <= (units > DIM_W'(2)) ? ROW_W'(units - DIM_W'(2)) : '0;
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
            un_place <= place_after;
            if (beat_pop) begin
              un_in_beat <= matrix_end[0] ? '0 : beat_next - un_beat_groups;
            end else begin
              un_in_beat <= beat_next;
            end
            bias_slot <= bias_slot + BSLOT_W'(eor[0]) + BSLOT_W'(pair && eor[1]);
            if (matrix_end[0]) begin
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

  assign un_step_end = extract && matrix_end[0] && un_final_matrix;

  // Row format checks of both groups
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      logic [LANES-1:0] col_bad;
      for (int j = 0; j < LANES; j++) begin
        logic [HLIM_W-1:0] column;
        column = HLIM_W'({chk[g].group.offset[j], LANE_W'(j)});
        if (chk[g].group.part == PART_X) begin
          col_bad[j] = column >= HLIM_W'(chk_x_limit);
        end else begin
          col_bad[j] = (column < HLIM_W'(chk_h_first)) || (column >= chk_h_limit);
        end
      end
      chk_bad[g] = chk_live[g] && ((chk[g].flag != chk[g].group.eor) || chk[g].reserved ||
          (|col_bad));
    end
  end

  // A pair is written only when the queue of each of its groups has room for two,
  // which the queues tell from their own registers. Behind a bad group nothing of the
  // step is written.
  always_comb begin
    room_ok = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if (((chk[0].engine == 1'(e)) || (chk_live[1] && (chk[1].engine == 1'(e)))) && !room[e]) begin
        room_ok = 1'b0;
      end
    end
  end

  assign chk_valid = chk_live[0];
  assign chk_error = |chk_bad;
  assign chk_write = chk_live[0] && !stop[chk_pick] && room_ok;
  assign write[0] = chk_write && !chk_bad[0];
  assign write[1] = chk_write && chk_live[1] && !chk_bad[0] && !chk_bad[1];
  assign chk_free = !chk_live[0] || stop[chk_pick] || chk_error || room_ok;
  assign chk_index = chk_pick;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic first;
      logic second;
      first  = write[0] && (chk[0].engine == 1'(e));
      second = write[1] && (chk[1].engine == 1'(e));
      push[e][0] = first || second;
      push[e][1] = first && second;
      push_group[e][0] = first ? chk[0].group : chk[1].group;
      push_group[e][1] = chk[1].group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_live <= '0;
      chk_pick <= 1'b0;
    end else if (chk_free) begin
      chk_live <= {pair, extract};
      if (extract) begin
        chk_pick <= un_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chk_free && extract) begin
      chk <= cut;
      chk_x_limit <= un_x_limit;
      chk_h_first <= un_h_first;
      chk_h_limit <= un_h_limit;
    end
  end

endmodule
