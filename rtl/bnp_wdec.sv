// Weight decoder. It requests the weight groups and biases of up to two queued steps
// through its two DMA clients, keeps the weight beats in a banked 256-beat buffer
// and the bias beats in a small flop buffer, and unpacks one group per cycle towards
// the MAC array. Every group is checked against the row format before it leaves, and
// a step that fails, gets a DMA error or is killed is dropped from the buffers by
// jumping the read pointers over its remaining beats.
module bnp_wdec
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_dma_rd_if.client wgt_rd,
    bnp_dma_rd_if.client bias_rd,
    bnp_wgrp_if.source grp
);

  localparam int WBANK_DEPTH = WBUF_BEATS / 2;
  localparam int WPTR_W = $clog2(WBUF_BEATS);
  localparam int WUSED_W = $clog2(WBUF_BEATS + 1);
  // Eight bias beats are 4,096 bits of flops and cover 64 rows
  localparam int BBUF_BEATS = 8;
  localparam int BPTR_W = $clog2(BBUF_BEATS);
  localparam int BUSED_W = $clog2(BBUF_BEATS + 1);
  localparam int BSLOT_W = $clog2(BIAS_ROWS_PER_BEAT);
  localparam int W8_GROUP_W = LANES * W8_ENTRY_W;
  localparam int W4_GROUP_W = LANES * W4_ENTRY_W;
  localparam int W4_FLAG_LSB = AXI_DATA_W - W4_FLAG_BITS;
  localparam int GPB_W = $clog2(W4_GROUPS_PER_BEAT + 1);
  localparam int GIR_W = K_W;
  // A third beat slot hides the cycle a read loses to a write into the same bank
  localparam int BEAT_SLOTS = 3;
  localparam int BEAT_CNT_W = $clog2(BEAT_SLOTS + 1);
  localparam int HLIM_W = DIM_W + 1;
  localparam logic [AXI_DATA_W-1:0] W4_RESERVED =
      {AXI_DATA_W{1'b1}} << (W4_FLAG_LSB + W4_GROUPS_PER_BEAT);

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    layer_type_e ltype;
    wfmt_e gate_fmt;
    wfmt_e proj_fmt;
    logic [DIM_W-1:0] in_width;
    logic [DIM_W-1:0] rec_width;
    logic [DIM_W-1:0] cells;
    logic [DIM_W-1:0] proj;
    logic [ROW_W-1:0] gate_rows;
    logic [K_W-1:0] k_x;
    logic [K_W-1:0] k_h;
    logic [K_W-1:0] k_p;
    logic [AXI_ADDR_W-1:0] gate_wptr;
    logic [AXI_ADDR_W-1:0] gate_bptr;
    logic [AXI_ADDR_W-1:0] proj_wptr;
    logic [AXI_ADDR_W-1:0] proj_bptr;
  } entry_t;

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

  // Command queue
  entry_t cmd_entry;
  entry_t [1:0] entry;
  logic [1:0][TAG_W-1:0] entry_tag;
  logic [1:0] valid;
  logic [1:0] drop;
  logic head;
  logic [1:0] unpacked;
  logic [1:0] finish;
  logic [1:0] idle;
  logic [1:0] error_valid;
  status_e [1:0] error_status;
  logic [1:0][WUSED_W-1:0] wbuf_unread;
  logic [1:0][BUSED_W-1:0] bbuf_unread;

  logic push;
  logic push_index;
  logic unused_pop;
  logic [1:0] kill_hit;
  logic [1:0] stop;
  logic [1:0] pipe_holds;

  // Request issuers
  logic [1:0] two_matrices;
  logic [1:0][1:0][ROW_W-1:0] wgt_rows;
  logic [1:0][1:0][K_W-1:0] wgt_groups;
  logic [1:0][1:0][AXI_ADDR_W-1:0] wgt_addr;
  logic [1:0][1:0] wgt_fmt;
  logic [1:0][1:0][K_W-1:0] bias_units;
  logic [1:0][1:0][AXI_ADDR_W-1:0] bias_addr;
  logic [1:0][TENANT_W-1:0] tenant;
  logic [1:0][SLOT_W-1:0] slot;
  logic wgt_keep;
  logic wgt_fault;
  logic wgt_index;
  logic bias_keep;
  logic bias_fault;
  logic bias_index;
  logic [WUSED_W-1:0] wgt_freed;
  logic [BUSED_W-1:0] bias_freed;

  // Weight buffer
  logic [WPTR_W-1:0] wbuf_wr;
  logic [WPTR_W-1:0] wbuf_rd;
  logic [1:0] bank_we;
  logic [1:0] bank_re;
  logic [1:0][WPTR_W-2:0] bank_addr;
  logic [1:0][AXI_DATA_W-1:0] bank_rdata;
  logic read_index;
  logic read_go;
  logic read_pend;
  logic read_pend_bank;
  logic read_pend_index;

  // Beat queue behind the buffer, slot 0 is the oldest
  logic [BEAT_SLOTS-1:0] beat_valid;
  logic [BEAT_SLOTS-1:0] beat_index;
  logic [BEAT_SLOTS-1:0][AXI_DATA_W-1:0] beat_data;
  logic beat_pop;
  logic [BEAT_SLOTS-1:0] beat_keep;
  logic [BEAT_SLOTS-1:0] beat_valid_next;
  logic [BEAT_SLOTS-1:0] beat_index_next;
  logic [BEAT_SLOTS-1:0][AXI_DATA_W-1:0] beat_data_next;
  logic [BEAT_CNT_W-1:0] beat_count;

  // Bias buffer
  logic [BBUF_BEATS-1:0][BIAS_ROWS_PER_BEAT-1:0][2*ACC_W-1:0] bias_mem;
  logic [BPTR_W-1:0] bbuf_wr;
  logic [BPTR_W-1:0] bbuf_rd;
  logic [BSLOT_W-1:0] bias_slot;
  logic bias_release;

  // Unpacker
  unpack_state_e un_state;
  logic un_index;
  logic un_matrix;
  logic un_pick_valid;
  logic un_pick;
  logic un_active;
  logic skip;
  logic skip_index;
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
  logic un_eor;
  logic un_matrix_end;
  logic un_beat_end;
  logic extract;
  logic [GPB_W-1:0] un_beat_groups;
  logic [W8_GROUP_W-1:0] raw8;
  logic [W4_GROUP_W-1:0] raw4;
  check_t extracted;

  // Check stage and output register
  logic chk_valid;
  check_t chk;
  logic chk_error;
  logic chk_free;
  logic [LANES-1:0] col_bad;
  logic out_valid;
  logic out_index;
  logic out_final;
  wgroup_t out_group;
  logic out_free;
  logic out_load;

  // Queue bookkeeping
  assign cmd_entry = '{
          tenant: step.cmd.tenant,
          slot: step.cmd.slot,
          ltype: step.cmd.ltype,
          gate_fmt: step.cmd.gate_fmt,
          proj_fmt: step.cmd.proj_fmt,
          in_width: step.cmd.in_width,
          rec_width: step.cmd.rec_width,
          cells: step.cmd.cells,
          proj: step.cmd.proj,
          gate_rows: step.cmd.gate_rows,
          k_x: step.cmd.k_x,
          k_h: step.cmd.k_h,
          k_p: step.cmd.k_p,
          gate_wptr: step.cmd.gate_wptr,
          gate_bptr: step.cmd.gate_bptr,
          proj_wptr: step.cmd.proj_wptr,
          proj_bptr: step.cmd.proj_bptr
      };

  bnp_step_queue #(
      .payload_t(entry_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_entry),
      .finish(finish),
      .idle(idle),
      .error_valid(error_valid),
      .error_status(error_status),
      .head(head),
      .push(push),
      .push_index(push_index),
      .pop(unused_pop),
      .entry_valid(valid),
      .entry_tag(entry_tag),
      .entry_payload(entry),
      .entry_drop(drop),
      .kill_hit(kill_hit)
  );

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      stop[e] = valid[e] && (drop[e] || kill_hit[e]);
    end
  end

  // Matrix descriptions for the issuers
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      two_matrices[e] = entry[e].ltype == LT_PLSTM;
      tenant[e] = entry[e].tenant;
      slot[e] = entry[e].slot;
      wgt_rows[e][0] = entry[e].gate_rows;
      wgt_rows[e][1] = ROW_W'(entry[e].proj);
      wgt_groups[e][0] = (entry[e].k_x + entry[e].k_h) >> LANE_W;
      wgt_groups[e][1] = entry[e].k_p >> LANE_W;
      wgt_addr[e][0] = entry[e].gate_wptr;
      wgt_addr[e][1] = entry[e].proj_wptr;
      wgt_fmt[e][0] = entry[e].gate_fmt;
      wgt_fmt[e][1] = entry[e].proj_fmt;
      bias_units[e][0] = K_W'(1);
      bias_units[e][1] = K_W'(1);
      bias_addr[e][0] = entry[e].gate_bptr;
      bias_addr[e][1] = entry[e].proj_bptr;
    end
  end

  bnp_wdec_req #(
      .MAX_BURST(AXI_MAX_BEATS),
      .BUF_BEATS(WBUF_BEATS),
      .MAX_PENDING(AXI_MAX_BEATS),
      .UNITS_FMT0(W8_GROUPS_PER_BEAT),
      .UNITS_FMT1(W4_GROUPS_PER_BEAT),
      .UNIT_W(ROW_W + K_W)
  ) u_wgt_req (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(valid),
      .entry_stop(stop),
      .head(head),
      .push(push),
      .push_index(push_index),
      .entry_tenant(tenant),
      .entry_slot(slot),
      .entry_two_matrices(two_matrices),
      .matrix_rows(wgt_rows),
      .matrix_units_per_row(wgt_groups),
      .matrix_addr(wgt_addr),
      .matrix_fmt(wgt_fmt),
      .freed(wgt_freed),
      .req_valid(wgt_rd.req_valid),
      .req_ready(wgt_rd.req_ready),
      .req(wgt_rd.req),
      .beat_valid(wgt_rd.beat_valid),
      .beat_last(wgt_rd.beat_last),
      .beat_err(wgt_rd.beat_err),
      .beat_keep(wgt_keep),
      .beat_fault(wgt_fault),
      .beat_index(wgt_index)
  );

  bnp_wdec_req #(
      .MAX_BURST(BBUF_BEATS / 2),
      .BUF_BEATS(BBUF_BEATS),
      .MAX_PENDING(BBUF_BEATS),
      .UNITS_FMT0(BIAS_ROWS_PER_BEAT),
      .UNITS_FMT1(BIAS_ROWS_PER_BEAT),
      .UNIT_W(ROW_W + 1)
  ) u_bias_req (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(valid),
      .entry_stop(stop),
      .head(head),
      .push(push),
      .push_index(push_index),
      .entry_tenant(tenant),
      .entry_slot(slot),
      .entry_two_matrices(two_matrices),
      .matrix_rows(wgt_rows),
      .matrix_units_per_row(bias_units),
      .matrix_addr(bias_addr),
      .matrix_fmt('0),
      .freed(bias_freed),
      .req_valid(bias_rd.req_valid),
      .req_ready(bias_rd.req_ready),
      .req(bias_rd.req),
      .beat_valid(bias_rd.beat_valid),
      .beat_last(bias_rd.beat_last),
      .beat_err(bias_rd.beat_err),
      .beat_keep(bias_keep),
      .beat_fault(bias_fault),
      .beat_index(bias_index)
  );

  // Weight buffer banks by beat parity
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_we[b]   = wgt_keep && (wbuf_wr[0] == 1'(b));
      bank_re[b]   = read_go && (wbuf_rd[0] == 1'(b));
      bank_addr[b] = bank_we[b] ? wbuf_wr[WPTR_W-1:1] : wbuf_rd[WPTR_W-1:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bnp_ram_1p #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(WBANK_DEPTH)
    ) u_ram (
        .clk(clk),
        .en(bank_we[b] || bank_re[b]),
        .we(bank_we[b]),
        .addr(bank_addr[b]),
        .wdata(wgt_rd.beat_data),
        .rdata(bank_rdata[b])
    );
  end

  // Buffer reader, beats in arrival order. A read waits a cycle when the arriving beat
  // goes to the same bank, because beats cannot be held back.
  assign read_index = (valid[head] && (wbuf_unread[head] != '0)) ? head : !head;
  assign read_go = valid[read_index] && (wbuf_unread[read_index] != '0) && !stop[read_index] &&
      !skip && (32'(beat_count) + 32'(read_pend) < BEAT_SLOTS) &&
      !(wgt_keep && (wbuf_wr[0] == wbuf_rd[0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbuf_wr <= '0;
      wbuf_rd <= '0;
      read_pend <= 1'b0;
      read_pend_bank <= 1'b0;
      read_pend_index <= 1'b0;
    end else begin
      if (wgt_keep) begin
        wbuf_wr <= wbuf_wr + 1'b1;
      end
      if (skip) begin
        wbuf_rd <= wbuf_rd + WPTR_W'(wbuf_unread[skip_index]);
      end else if (read_go) begin
        wbuf_rd <= wbuf_rd + 1'b1;
      end
      read_pend <= read_go;
      read_pend_bank <= wbuf_rd[0];
      read_pend_index <= read_index;
    end
  end

  assign wgt_freed = skip ? wbuf_unread[skip_index] : WUSED_W'(read_go);

  // Beat queue with removal of stopped steps
  always_comb begin
    logic [BEAT_CNT_W-1:0] fill;
    beat_count = '0;
    for (int i = 0; i < BEAT_SLOTS; i++) begin
      beat_count   = beat_count + BEAT_CNT_W'(beat_valid[i]);
      beat_keep[i] = beat_valid[i] && !stop[beat_index[i]] && !((i == 0) && beat_pop);
    end
    beat_valid_next = '0;
    beat_index_next = beat_index;
    beat_data_next = beat_data;
    fill = '0;
    for (int i = 0; i < BEAT_SLOTS; i++) begin
      if (beat_keep[i]) begin
        beat_valid_next[fill] = 1'b1;
        beat_index_next[fill] = beat_index[i];
        beat_data_next[fill] = beat_data[i];
        fill = fill + 1'b1;
      end
    end
    if (read_pend && !stop[read_pend_index] && (32'(fill) < BEAT_SLOTS)) begin
      beat_valid_next[fill] = 1'b1;
      beat_index_next[fill] = read_pend_index;
      beat_data_next[fill]  = bank_rdata[read_pend_bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= '0;
      beat_index <= '0;
    end else begin
      beat_valid <= beat_valid_next;
      beat_index <= beat_index_next;
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= beat_data_next;
  end

  // Bias buffer
  assign bias_release = extract && un_eor && ((bias_slot == '1) || un_matrix_end);
  assign bias_freed   = skip ? bbuf_unread[skip_index] : BUSED_W'(bias_release);

  always_ff @(posedge clk) begin
    if (bias_keep) begin
      bias_mem[bbuf_wr] <= bias_rd.beat_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bbuf_wr   <= '0;
      bbuf_rd   <= '0;
      bias_slot <= '0;
    end else begin
      if (bias_keep) begin
        bbuf_wr <= bbuf_wr + 1'b1;
      end
      if (skip) begin
        bbuf_rd   <= bbuf_rd + BPTR_W'(bbuf_unread[skip_index]);
        bias_slot <= '0;
      end else if (bias_release) begin
        bbuf_rd   <= bbuf_rd + 1'b1;
        bias_slot <= '0;
      end else if (extract && un_eor) begin
        bias_slot <= bias_slot + 1'b1;
      end
    end
  end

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
  assign extract = (un_state == UN_RUN) && !stop[un_index] && beat_valid[0] && chk_free &&
      (!un_eor || (bbuf_unread[un_index] != '0));
  assign beat_pop = extract && un_beat_end;

  always_comb begin
    raw8 = '0;
    raw4 = '0;
    for (int g = 0; g < W8_GROUPS_PER_BEAT; g++) begin
      if (un_in_beat == GPB_W'(g)) begin
        raw8 = beat_data[0][g*W8_GROUP_W+:W8_GROUP_W];
      end
    end
    for (int g = 0; g < W4_GROUPS_PER_BEAT; g++) begin
      if (un_in_beat == GPB_W'(g)) begin
        raw4 = beat_data[0][g*W4_GROUP_W+:W4_GROUP_W];
      end
    end

    extracted = '0;
    extracted.index = un_index;
    extracted.final_group = un_matrix_end && un_final_matrix;
    extracted.x_limit = un_x_limit;
    extracted.h_first = un_h_first;
    extracted.h_limit = un_h_limit;
    if (un_fmt == WF_INT4) begin
      extracted.flag = beat_data[0][W4_FLAG_LSB+32'(un_in_beat)];
      extracted.reserved = |(beat_data[0] & W4_RESERVED);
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
      extracted.group.bias_x = bias_mem[bbuf_rd][bias_slot][ACC_W-1:0];
      extracted.group.bias_h = bias_mem[bbuf_rd][bias_slot][2*ACC_W-1:ACC_W];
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
            un_row_groups <= (entry[un_index].k_x + entry[un_index].k_h) >> LANE_W;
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

        default: un_state <= UN_IDLE;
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

  assign grp.valid = out_valid;
  assign grp.group = out_group;

  // Anything of an entry still between the buffer and the MAC array
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      pipe_holds[e] = (read_pend && (read_pend_index == 1'(e))) ||
          (|(beat_valid & ~(beat_index ^ {BEAT_SLOTS{1'(e)}}))) ||
          (chk_valid && (chk.index == 1'(e))) || (out_valid && (out_index == 1'(e)));
    end
  end

  // Unit events per entry. A stopped step is reported before its outstanding beats
  // return, and the issuers discard those beats as they arrive.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      finish[e] = out_valid && grp.ready && out_final && (out_index == 1'(e));
      idle[e] = unpacked[e] && !pipe_holds[e];
      error_valid[e] = 1'b1;
      if (wgt_fault && (wgt_index == 1'(e))) begin
        error_status[e] = (wgt_rd.beat_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end else if (bias_fault && (bias_index == 1'(e))) begin
        error_status[e] = (bias_rd.beat_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end else if (chk_valid && chk_error && (chk.index == 1'(e))) begin
        error_status[e] = ST_FORMAT;
      end else begin
        error_valid[e]  = 1'b0;
        error_status[e] = ST_OK;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unpacked <= '0;
      wbuf_unread <= '0;
      bbuf_unread <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if ((un_state == UN_RUN) && extract && un_matrix_end && un_final_matrix &&
            (un_index == 1'(e))) begin
          unpacked[e] <= 1'b1;
        end
        if (skip && (skip_index == 1'(e))) begin
          unpacked[e] <= 1'b1;
        end

        wbuf_unread[e] <= wbuf_unread[e] + WUSED_W'(wgt_keep && (wgt_index == 1'(e))) -
            WUSED_W'(read_go && (read_index == 1'(e))) -
            ((skip && (skip_index == 1'(e))) ? wbuf_unread[e] : '0);
        bbuf_unread[e] <= bbuf_unread[e] + BUSED_W'(bias_keep && (bias_index == 1'(e))) -
            BUSED_W'(bias_release && (un_index == 1'(e))) -
            ((skip && (skip_index == 1'(e))) ? bbuf_unread[e] : '0);
      end

      if (push) begin
        unpacked[push_index] <= 1'b0;
      end
    end
  end

endmodule
