// Weight decoder. It requests the weight groups and biases of up to two queued steps
// through its two DMA clients, keeps the weight beats in a banked buffer and the bias
// beats in a smaller one, and feeds the unpacker, which checks up to two groups a cycle
// and deals them to the group queues of the two row engines by unit parity. Both
// buffers are RAMs read ahead into small beat queues. A step that fails, gets a DMA
// error or is killed is dropped from the buffers and the group queues by jumping
// pointers over its beats and groups. Both beat streams are registered at the ports,
// so the buffers and the issuers see every beat a cycle after it arrives.
module bnp_wdec
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_dma_rd_if.client wgt_rd,
    bnp_dma_rd_if.client bias_rd,
    bnp_wgrp_if.source grp[ENGINES]
);

  localparam int WBANK_DEPTH = WBUF_BEATS / 2;
  localparam int WPTR_W = $clog2(WBUF_BEATS);
  localparam int WUSED_W = $clog2(WBUF_BEATS + 1);
  // The bias beats sit in the first words of a RAM as deep as the smallest macro
  localparam int BIAS_RAM_DEPTH = 64;
  localparam int BADDR_W = $clog2(BIAS_RAM_DEPTH);
  localparam int BPTR_W = $clog2(BBUF_BEATS);
  localparam int BUSED_W = $clog2(BBUF_BEATS + 1);
  localparam int BIAS_AHEAD = 2;
  localparam int BAHEAD_W = $clog2(BIAS_AHEAD + 1);
  // The unpacker needs two beats in view at one beat a cycle. A read is decided without
  // the pop of its own cycle, and a fourth slot hides that and the cycle a read loses
  // to a write into the same bank.
  localparam int BEAT_SLOTS = 4;
  localparam int BEAT_CNT_W = $clog2(BEAT_SLOTS + 1);
  localparam int BEAT_SLOT_W = $clog2(BEAT_SLOTS);

  // Beat registers at the DMA ports
  logic wgt_beat_valid;
  logic wgt_beat_last;
  dma_err_e wgt_beat_err;
  logic [AXI_DATA_W-1:0] wgt_beat_data;
  logic bias_beat_valid;
  logic bias_beat_last;
  dma_err_e bias_beat_err;
  logic [AXI_DATA_W-1:0] bias_beat_data;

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

  // Beat queue behind the buffer, position 0 is the oldest. A beat stays in the store
  // slot it was written to, and the queue keeps the slot number of each position.
  logic [BEAT_SLOTS-1:0] beat_valid;
  logic [BEAT_SLOTS-1:0] beat_index;
  logic [BEAT_SLOTS-1:0][BEAT_SLOT_W-1:0] beat_slot;
  logic [BEAT_SLOTS-1:0][AXI_DATA_W-1:0] beat_store;
  logic [1:0][AXI_DATA_W-1:0] beat_window;
  logic beat_pop;
  logic [BEAT_SLOTS-1:0] beat_keep;
  logic [BEAT_SLOTS-1:0] beat_valid_next;
  logic [BEAT_SLOTS-1:0] beat_index_next;
  logic [BEAT_SLOTS-1:0][BEAT_SLOT_W-1:0] beat_slot_next;
  logic [BEAT_SLOTS-1:0] slot_taken;
  logic [BEAT_SLOT_W-1:0] free_slot;
  logic beat_insert;
  logic [BEAT_CNT_W-1:0] beat_count;

  // Bias buffer and the beats read ahead of the unpacker
  logic [BPTR_W-1:0] bbuf_wr;
  logic [BPTR_W-1:0] bbuf_rd;
  logic [BPTR_W-1:0] bbuf_fetch;
  logic [BUSED_W-1:0] bbuf_stored;
  logic [AXI_DATA_W-1:0] bias_rdata;
  logic bias_read;
  logic bias_pend;
  logic bias_push;
  logic bias_bypass;
  logic [BIAS_AHEAD-1:0][AXI_DATA_W-1:0] bias_ahead;
  logic bias_oldest;
  logic [BAHEAD_W-1:0] bias_count;
  logic bias_release;
  logic [1:0] bias_one;
  logic [1:0] bias_two;
  logic [1:0][AXI_DATA_W-1:0] bias_view;

  // Unpacker
  logic un_index;
  logic skip;
  logic skip_index;
  logic un_step_end;
  logic chk_valid;
  logic chk_error;
  logic chk_index;

  // Group queues
  logic [ENGINES-1:0] queue_room;
  logic [ENGINES-1:0][1:0] queue_push;
  wgroup_t [ENGINES-1:0][1:0] queue_group;
  logic [ENGINES-1:0][1:0] queue_holds;

  // The beat fields load every cycle without an enable, so each port bit drives exactly one
  // flop. That keeps the hold buffering of the unit's input delay off the RAM pins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wgt_beat_valid  <= 1'b0;
      bias_beat_valid <= 1'b0;
    end else begin
      wgt_beat_valid  <= wgt_rd.beat_valid;
      bias_beat_valid <= bias_rd.beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    wgt_beat_last  <= wgt_rd.beat_last;
    wgt_beat_err   <= wgt_rd.beat_err;
    wgt_beat_data  <= wgt_rd.beat_data;
    bias_beat_last <= bias_rd.beat_last;
    bias_beat_err  <= bias_rd.beat_err;
    bias_beat_data <= bias_rd.beat_data;
  end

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
          gate_groups: (step.cmd.k_x + step.cmd.k_h) >> LANE_W,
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
      wgt_groups[e][0] = entry[e].gate_groups;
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
      .MAX_PENDING(WGT_MAX_BURSTS),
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
      .beat_valid(wgt_beat_valid),
      .beat_last(wgt_beat_last),
      .beat_err(wgt_beat_err),
      .beat_keep(wgt_keep),
      .beat_fault(wgt_fault),
      .beat_index(wgt_index)
  );

  bnp_wdec_req #(
      .MAX_BURST(BIAS_MAX_BEATS),
      .BUF_BEATS(BBUF_BEATS),
      .MAX_PENDING(BIAS_MAX_BURSTS),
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
      .beat_valid(bias_beat_valid),
      .beat_last(bias_beat_last),
      .beat_err(bias_beat_err),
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
        .wdata(wgt_beat_data),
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

  // The arriving beat takes a slot that no queued beat holds, found from the registered
  // queue so that neither a pop nor a stop reaches the wide store. A read is issued only
  // while at most three beats are queued, so such a slot exists whenever one arrives, and
  // a slot emptied in the same cycle is simply not reused until the next.
  always_comb begin
    slot_taken = '0;
    for (int i = 0; i < BEAT_SLOTS; i++) begin
      if (beat_valid[i]) begin
        slot_taken[beat_slot[i]] = 1'b1;
      end
    end
    free_slot = '0;
    for (int p = BEAT_SLOTS - 1; p >= 0; p--) begin
      if (!slot_taken[p]) begin
        free_slot = BEAT_SLOT_W'(p);
      end
    end
  end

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
    beat_slot_next = beat_slot;
    fill = '0;
    for (int i = 0; i < BEAT_SLOTS; i++) begin
      if (beat_keep[i]) begin
        beat_valid_next[BEAT_SLOT_W'(fill)] = 1'b1;
        beat_index_next[BEAT_SLOT_W'(fill)] = beat_index[i];
        beat_slot_next[BEAT_SLOT_W'(fill)] = beat_slot[i];
        fill = fill + 1'b1;
      end
    end
    beat_insert = read_pend && !stop[read_pend_index] && (32'(fill) < BEAT_SLOTS);
    if (beat_insert) begin
      beat_valid_next[BEAT_SLOT_W'(fill)] = 1'b1;
      beat_index_next[BEAT_SLOT_W'(fill)] = read_pend_index;
      beat_slot_next[BEAT_SLOT_W'(fill)]  = free_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= '0;
      beat_index <= '0;
      beat_slot  <= '0;
    end else begin
      beat_valid <= beat_valid_next;
      beat_index <= beat_index_next;
      beat_slot  <= beat_slot_next;
    end
  end

  // A beat of a stopped step is stored too, in a slot that no queued beat points to
  always_ff @(posedge clk) begin
    if (read_pend) begin
      beat_store[free_slot] <= bank_rdata[read_pend_bank];
    end
  end

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      beat_window[w] = beat_store[0];
      for (int p = 1; p < BEAT_SLOTS; p++) begin
        if (beat_slot[w] == BEAT_SLOT_W'(p)) begin
          beat_window[w] = beat_store[p];
        end
      end
    end
  end

  // Bias buffer
  assign bias_freed = skip ? bbuf_unread[skip_index] : BUSED_W'(bias_release);
  assign bbuf_stored = bbuf_unread[0] + bbuf_unread[1];

  // An arriving beat has the RAM port, and the read ahead waits for a free cycle
  assign bias_read = !bias_keep && !skip && (32'(bias_count) + 32'(bias_pend) < BIAS_AHEAD) &&
      (32'(bbuf_stored) > 32'(bias_count) + 32'(bias_pend));
  assign bias_push = bias_pend && !skip;

  // An arriving beat holds the port, so a run of arriving beats would starve the read
  // ahead. When every stored beat is already ahead, the arriving beat is the next one
  // in order and also goes straight into the read ahead.
  assign bias_bypass = bias_keep && !skip && !bias_pend &&
      (32'(bias_count) < BIAS_AHEAD) && (32'(bbuf_stored) == 32'(bias_count));

  bnp_ram_1p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BIAS_RAM_DEPTH)
  ) u_bias_ram (
      .clk(clk),
      .en(bias_keep || bias_read),
      .we(bias_keep),
      .addr(BADDR_W'(bias_keep ? bbuf_wr : bbuf_fetch)),
      .wdata(bias_beat_data),
      .rdata(bias_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bbuf_wr <= '0;
      bbuf_rd <= '0;
      bbuf_fetch <= '0;
      bias_pend <= 1'b0;
      bias_oldest <= 1'b0;
      bias_count <= '0;
    end else begin
      if (bias_keep) begin
        bbuf_wr <= bbuf_wr + 1'b1;
      end
      bias_pend <= bias_read;

      // A skip empties the read-ahead queue and reads again from the new start
      if (skip) begin
        bbuf_rd <= bbuf_rd + BPTR_W'(bbuf_unread[skip_index]);
        bbuf_fetch <= bbuf_rd + BPTR_W'(bbuf_unread[skip_index]);
        bias_count <= '0;
      end else begin
        if (bias_read || bias_bypass) begin
          bbuf_fetch <= bbuf_fetch + 1'b1;
        end
        if (bias_release) begin
          bbuf_rd <= bbuf_rd + 1'b1;
          bias_oldest <= !bias_oldest;
        end
        bias_count <= bias_count + BAHEAD_W'(bias_push || bias_bypass) - BAHEAD_W'(bias_release);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bias_push) begin
      bias_ahead[bias_oldest^bias_count[0]] <= bias_rdata;
    end else if (bias_bypass) begin
      bias_ahead[bias_oldest^bias_count[0]] <= bias_beat_data;
    end
  end

  // Bias beats of the current rows, oldest first
  assign bias_view[0] = bias_ahead[bias_oldest];
  assign bias_view[1] = bias_ahead[!bias_oldest];
  for (genvar e = 0; e < 2; e++) begin : g_bias_ready
    assign bias_one[e] = (bbuf_unread[e] != '0) && (bias_count != '0);
    assign bias_two[e] = (32'(bbuf_unread[e]) >= 2) && (32'(bias_count) >= 2);
  end

  bnp_wdec_unpack u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .valid(valid),
      .head(head),
      .entry(entry),
      .entry_tag(entry_tag),
      .unpacked(unpacked),
      .drop(drop),
      .stop(stop),
      .beat_valid(beat_valid[1:0]),
      .beat_data(beat_window),
      .beat_pop(beat_pop),
      .bias_one(bias_one),
      .bias_two(bias_two),
      .bias_data(bias_view),
      .bias_release(bias_release),
      .un_index(un_index),
      .un_step_end(un_step_end),
      .skip(skip),
      .skip_index(skip_index),
      .chk_valid(chk_valid),
      .chk_error(chk_error),
      .chk_index(chk_index),
      .room(queue_room),
      .push(queue_push),
      .push_group(queue_group)
  );

  // Group queue of each engine
  for (genvar e = 0; e < ENGINES; e++) begin : g_queue
    bnp_wdec_queue #(
        .DEPTH(GROUP_QUEUE_DEPTH)
    ) u_group_queue (
        .clk(clk),
        .rst_n(rst_n),
        .head(head),
        .stop(stop),
        .push(queue_push[e]),
        .push_index(chk_index),
        .push_group(queue_group[e]),
        .room(queue_room[e]),
        .holds(queue_holds[e]),
        .grp(grp[e])
    );
  end

  // Anything of an entry still between the buffer and the MAC arrays
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      pipe_holds[e] = (read_pend && (read_pend_index == 1'(e))) ||
          (|(beat_valid & ~(beat_index ^ {BEAT_SLOTS{1'(e)}}))) ||
          (chk_valid && (chk_index == 1'(e)));
      for (int q = 0; q < ENGINES; q++) begin
        pipe_holds[e] = pipe_holds[e] || queue_holds[q][e];
      end
    end
  end

  // Unit events per entry. A step is finished once its last group has left both group
  // queues. A stopped step is reported before its outstanding beats return, and the
  // issuers discard those beats as they arrive.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      idle[e] = unpacked[e] && !pipe_holds[e];
      finish[e] = idle[e];
      error_valid[e] = 1'b1;
      if (wgt_fault && (wgt_index == 1'(e))) begin
        error_status[e] = (wgt_beat_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end else if (bias_fault && (bias_index == 1'(e))) begin
        error_status[e] = (bias_beat_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end else if (chk_valid && chk_error && (chk_index == 1'(e))) begin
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
        if (un_step_end && (un_index == 1'(e))) begin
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
