// Write side of the state manager. Columns from the cell updates, merged back into the
// dealt order, are split into the h state, output and cell-record destinations, each a
// 64-beat ring in which runs of contiguous records are merged into requests of up to 16
// beats. Sealed runs go to the request side, and their writes are counted per step
// until the responses are back.
module bnp_state_writer
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_wr_if.client st_wr,
    bnp_col_if.sink col[ENGINES],

    input logic head,
    input logic [QUEUE-1:0] slot_valid,
    input logic [QUEUE-1:0] slot_new,
    input logic [QUEUE-1:0] slot_drop,
    input logic [QUEUE-1:0][TAG_W-1:0] slot_tag,
    input logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant,
    input logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_out_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr,
    input logic [QUEUE-1:0][STREAMS-1:0] slot_active_mask,
    input logic [QUEUE-1:0][DIM_W-1:0] slot_gate_units,
    input logic [QUEUE-1:0][DIM_W-1:0] slot_proj_units,

    output logic write_err_valid,
    output logic write_err_slot,
    output dma_err_e write_err,
    output logic [QUEUE-1:0] slot_last_seen,
    output logic [QUEUE-1:0] slot_write_idle
);

  localparam int DESTS = 3;
  localparam int D_H = 0;
  localparam int D_OUT = 1;
  localparam int D_C = 2;
  localparam int BEAT_STREAMS = (STREAMS < 32) ? STREAMS : 32;
  localparam int H_W = STREAMS * W8_W;
  localparam int C_W = BEAT_STREAMS * CELL_W;
  localparam int RING = 64;
  localparam int RING_W = $clog2(RING);
  localparam int FILL_W = RING_W + 1;
  localparam int MAX_BEATS = AXI_MAX_BEATS;
  localparam int BEATS_W = $clog2(MAX_BEATS) + 1;
  localparam int SEALED = 4;
  localparam int SEALED_W = $clog2(SEALED);
  localparam int PENDING_W = 7;
  localparam int ADDR_LOW_W = 24;

  typedef struct packed {
    logic owner;
    logic [ADDR_LOW_W-1:0] addr_low;
    logic addr_carry;
    logic [BEATS_W-1:0] beats;
  } sealed_t;

  // Column intake in dealt order
  logic merge_valid;
  logic merge_owner;
  logic [ROW_W-1:0] merge_col;
  logic [DESTS-1:0] merge_dest;
  logic merge_last;
  // Source engine and its own last flag are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINE_W-1:0] merge_engine;
  logic merge_own_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS-1:0][W8_W-1:0] merge_h;
  logic [STREAMS-1:0][CELL_W-1:0] merge_c;
  logic [QUEUE-1:0] slot_held;
  logic in_free;
  logic in_load;

  // Column stage
  logic in_valid;
  logic in_phase;
  logic in_owner;
  logic [ROW_W-1:0] in_col;
  logic [DESTS-1:0] in_dest;
  logic in_last;
  logic [H_W-1:0] in_h;
  logic [STREAMS-1:0][CELL_W-1:0] in_c;
  logic in_done;
  logic in_stall;
  logic [DESTS-1:0] want;
  logic [DESTS-1:0] pre_seal;
  logic [DESTS-1:0] post_seal;
  logic [DESTS-1:0] last_seal;
  logic [DESTS-1:0] append;
  logic [DESTS-1:0] ring_write;
  logic [DESTS-1:0] room_ok;

  // Open runs
  logic [DESTS-1:0] open_valid;
  logic [DESTS-1:0] open_owner;
  logic [DESTS-1:0][ROW_W-1:0] open_start;
  logic [DESTS-1:0][ROW_W-1:0] open_next;
  logic [DESTS-1:0][BEATS_W-1:0] open_beats;
  logic [DESTS-1:0][FILL_W-1:0] open_ptr;
  logic [DESTS-1:0] open_discard;
  logic [DESTS-1:0] seal;
  logic [DESTS-1:0] sealed_room;
  logic [DESTS-1:0] run_owner;
  logic [DESTS-1:0][ROW_W-1:0] run_start;
  logic [DESTS-1:0][BEATS_W-1:0] run_beats;
  logic [DESTS-1:0][AXI_ADDR_W-1:0] run_base;
  logic [DESTS-1:0][ADDR_LOW_W:0] run_addr_low;

  // Rings
  logic [DESTS-1:0][FILL_W-1:0] ring_tail;
  logic [DESTS-1:0][FILL_W-1:0] ring_head;
  logic [DESTS-1:0][FILL_W-1:0] ring_fill;
  logic [DESTS-1:0] ram_en;
  logic [DESTS-1:0] ram_read;
  logic [DESTS-1:0][RING_W-1:0] ram_addr;
  logic [H_W-1:0] h_rdata;
  logic [H_W-1:0] out_rdata;
  logic [C_W-1:0] c_rdata;
  logic [C_W-1:0] c_wdata;

  // Sealed runs per destination
  sealed_t sealed_fifo[DESTS][SEALED];
  logic [DESTS-1:0][SEALED_W-1:0] sealed_wr_ptr;
  logic [DESTS-1:0][SEALED_W-1:0] sealed_rd_ptr;
  logic [DESTS-1:0][SEALED_W:0] sealed_count;
  logic [DESTS-1:0] sealed_pop;
  logic [DESTS-1:0] sealed_ready;
  logic [DESTS-1:0] sealed_owner;
  logic [DESTS-1:0][ADDR_LOW_W-1:0] sealed_addr_low;
  logic [DESTS-1:0] sealed_addr_carry;
  logic [DESTS-1:0][BEATS_W-1:0] sealed_beats;

  // Request side
  logic skip_valid;
  logic skip_owner;
  logic resp_valid;
  logic resp_owner;
  logic [QUEUE-1:0][PENDING_W-1:0] slot_pending;
  logic [QUEUE-1:0][PENDING_W-1:0] sealed_now;

  bnp_state_merge #(
      .QUEUE(QUEUE),
      .DESTS(DESTS)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .col(col),
      .head(head),
      .slot_valid(slot_valid),
      .slot_new(slot_new),
      .slot_drop(slot_drop),
      .slot_tag(slot_tag),
      .slot_gate_units(slot_gate_units),
      .slot_proj_units(slot_proj_units),
      .stage_free(in_free),
      .merge_valid(merge_valid),
      .merge_engine(merge_engine),
      .merge_owner(merge_owner),
      .merge_col(merge_col),
      .merge_dest(merge_dest),
      .merge_last(merge_last),
      .merge_own_last(merge_own_last),
      .merge_h(merge_h),
      .merge_c(merge_c),
      .slot_held(slot_held)
  );

  // Column stage: one column, or two cycles when it carries a cell record
  assign in_free = !in_valid || in_done;
  assign in_load = in_free && merge_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_phase <= 1'b0;
    end else if (in_load) begin
      in_valid <= 1'b1;
      in_phase <= 1'b0;
    end else if (in_done) begin
      in_valid <= 1'b0;
    end else if (in_valid && !in_stall && want[D_C]) begin
      in_phase <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      in_owner <= merge_owner;
      in_col <= merge_col;
      in_dest <= merge_dest;
      in_last <= merge_last;
      in_h <= merge_h;
      in_c <= merge_c;
    end
  end

  assign want = (in_valid && !slot_drop[in_owner]) ? in_dest : '0;

  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    localparam int BEATS_PER_COL = (d == D_C) ? 2 : 1;

    assign open_discard[d] = open_valid[d] && slot_drop[open_owner[d]];
    assign pre_seal[d] = want[d] && !in_phase && open_valid[d] && !open_discard[d] &&
                         ((open_owner[d] != in_owner) || (open_next[d] != in_col));
    assign ring_fill[d] = ring_tail[d] - ring_head[d];
    assign sealed_room[d] = (sealed_count[d] != (SEALED_W + 1)'(SEALED));
    assign room_ok[d] = (ring_fill[d] <= FILL_W'(RING - BEATS_PER_COL)) && sealed_room[d];

    // Record beats go in during phase 0, the second cell-record beat in phase 1
    assign ring_write[d] = want[d] && !in_stall && ((d == D_C) || !in_phase);
    assign append[d] = want[d] && !in_stall && !in_phase;

    // Run as it stands after this cycle's record
    always_comb begin
      run_owner[d] = open_owner[d];
      run_start[d] = open_start[d];
      run_beats[d] = open_beats[d];
      if (append[d] && !open_valid[d]) begin
        run_owner[d] = in_owner;
        run_start[d] = in_col;
        run_beats[d] = BEATS_W'(BEATS_PER_COL);
      end else if (append[d]) begin
        run_beats[d] = open_beats[d] + BEATS_W'(BEATS_PER_COL);
      end
    end

    // Low part of the run's address, carried into the high part at request time
    if (d == D_H) begin : g_h_base
      assign run_base[d] = slot_h_addr[run_owner[d]];
    end else if (d == D_OUT) begin : g_out_base
      assign run_base[d] = slot_out_addr[run_owner[d]];
    end else begin : g_c_base
      assign run_base[d] = slot_c_addr[run_owner[d]];
    end
    assign run_addr_low[d] = {1'b0, run_base[d][ADDR_LOW_W-1:0]} +
        ((ADDR_LOW_W + 1)'(run_start[d]) << ((d == D_C) ? 7 : BEAT_SHIFT));

    // Seal when full, at the step's last column, or ahead of a gap
    if (d == D_C) begin : g_c_seal
      assign post_seal[d] = want[d] && !in_stall && in_phase &&
                            ((open_beats[d] == BEATS_W'(MAX_BEATS)) || in_last);
    end else begin : g_col_seal
      assign post_seal[d] = append[d] && ((run_beats[d] == BEATS_W'(MAX_BEATS)) || in_last);
    end
    assign last_seal[d] = in_valid && !slot_drop[in_owner] && in_last && !in_stall &&
                          !want[d] && !in_phase && open_valid[d] && (open_owner[d] == in_owner);
    assign seal[d] = (pre_seal[d] && sealed_room[d]) || post_seal[d] || last_seal[d];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_valid[d] <= 1'b0;
        open_owner[d] <= 1'b0;
        open_start[d] <= '0;
        open_next[d]  <= '0;
        open_beats[d] <= '0;
        open_ptr[d]   <= '0;
        ring_tail[d]  <= '0;
      end else if (open_discard[d]) begin
        // Unsent records of a dropped step are the newest in the ring
        open_valid[d] <= 1'b0;
        ring_tail[d]  <= open_ptr[d];
      end else begin
        if (ring_write[d]) begin
          ring_tail[d] <= ring_tail[d] + 1'b1;
        end
        if (append[d]) begin
          if (!open_valid[d]) begin
            open_ptr[d] <= ring_tail[d];
          end
          open_valid[d] <= 1'b1;
          open_owner[d] <= run_owner[d];
          open_start[d] <= run_start[d];
          open_beats[d] <= run_beats[d];
          open_next[d]  <= in_col + 1'b1;
        end
        if (seal[d]) begin
          open_valid[d] <= 1'b0;
        end
      end
    end

    // Sealed runs
    always_ff @(posedge clk) begin
      if (seal[d]) begin
        sealed_fifo[d][sealed_wr_ptr[d]] <= '{
            owner: run_owner[d],
            addr_low: run_addr_low[d][ADDR_LOW_W-1:0],
            addr_carry: run_addr_low[d][ADDR_LOW_W],
            beats: run_beats[d]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sealed_wr_ptr[d] <= '0;
        sealed_rd_ptr[d] <= '0;
        sealed_count[d]  <= '0;
      end else begin
        if (seal[d]) begin
          sealed_wr_ptr[d] <= sealed_wr_ptr[d] + 1'b1;
        end
        if (sealed_pop[d]) begin
          sealed_rd_ptr[d] <= sealed_rd_ptr[d] + 1'b1;
        end
        sealed_count[d] <= sealed_count[d] + (SEALED_W + 1)'(seal[d]) -
                           (SEALED_W + 1)'(sealed_pop[d]);
      end
    end

    assign sealed_ready[d] = (sealed_count[d] != '0);
    assign sealed_owner[d] = sealed_fifo[d][sealed_rd_ptr[d]].owner;
    assign sealed_addr_low[d] = sealed_fifo[d][sealed_rd_ptr[d]].addr_low;
    assign sealed_addr_carry[d] = sealed_fifo[d][sealed_rd_ptr[d]].addr_carry;
    assign sealed_beats[d] = sealed_fifo[d][sealed_rd_ptr[d]].beats;
    assign ram_en[d] = ring_write[d] || ram_read[d];
    assign ram_addr[d] = ring_write[d] ? ring_tail[d][RING_W-1:0] : ring_head[d][RING_W-1:0];
  end

  // Phase 0 waits for room, for seals ahead of a gap and for dropped runs to clear
  always_comb begin
    in_stall = 1'b0;
    for (int d = 0; d < DESTS; d++) begin
      if (open_discard[d]) begin
        in_stall = 1'b1;
      end
      if (!in_phase && want[d] && !room_ok[d]) begin
        in_stall = 1'b1;
      end
      if (!in_phase && in_last && !sealed_room[d]) begin
        in_stall = 1'b1;
      end
    end
    if (pre_seal != '0) begin
      in_stall = 1'b1;
    end
  end

  assign in_done = in_valid && !in_stall && (!want[D_C] || in_phase);

  // Record beat 1 holds streams 32 to 63, so it stays zero in a build of fewer streams
  if (STREAMS > BEAT_STREAMS) begin : g_c_upper
    assign c_wdata = in_phase ? in_c[STREAMS-1:BEAT_STREAMS] : in_c[BEAT_STREAMS-1:0];
  end else begin : g_c_lower
    assign c_wdata = in_phase ? '0 : in_c;
  end

  bnp_ram_1p #(
      .WIDTH(H_W),
      .DEPTH(RING)
  ) u_h_ring (
      .clk(clk),
      .en(ram_en[D_H]),
      .we(ring_write[D_H]),
      .addr(ram_addr[D_H]),
      .wdata(in_h),
      .rdata(h_rdata)
  );

  bnp_ram_1p #(
      .WIDTH(H_W),
      .DEPTH(RING)
  ) u_out_ring (
      .clk(clk),
      .en(ram_en[D_OUT]),
      .we(ring_write[D_OUT]),
      .addr(ram_addr[D_OUT]),
      .wdata(in_h),
      .rdata(out_rdata)
  );

  bnp_ram_1p #(
      .WIDTH(C_W),
      .DEPTH(RING)
  ) u_c_ring (
      .clk(clk),
      .en(ram_en[D_C]),
      .we(ring_write[D_C]),
      .addr(ram_addr[D_C]),
      .wdata(c_wdata),
      .rdata(c_rdata)
  );

  // Requests, data beats and responses
  bnp_state_issue #(
      .QUEUE(QUEUE),
      .DESTS(DESTS),
      .RING_W(RING_W),
      .BEATS_W(BEATS_W),
      .ADDR_LOW_W(ADDR_LOW_W),
      .H_W(H_W),
      .C_W(C_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .st_wr(st_wr),
      .slot_drop(slot_drop),
      .slot_tenant(slot_tenant),
      .slot_job_slot(slot_job_slot),
      .slot_h_addr(slot_h_addr),
      .slot_out_addr(slot_out_addr),
      .slot_c_addr(slot_c_addr),
      .slot_active_mask(slot_active_mask),
      .sealed_ready(sealed_ready),
      .sealed_owner(sealed_owner),
      .sealed_addr_low(sealed_addr_low),
      .sealed_addr_carry(sealed_addr_carry),
      .sealed_beats(sealed_beats),
      .sealed_pop(sealed_pop),
      .ring_write(ring_write),
      .ring_read(ram_read),
      .ring_head(ring_head),
      .h_rdata(h_rdata),
      .out_rdata(out_rdata),
      .c_rdata(c_rdata),
      .skip_valid(skip_valid),
      .skip_owner(skip_owner),
      .resp_valid(resp_valid),
      .resp_owner(resp_owner),
      .write_err_valid(write_err_valid),
      .write_err(write_err)
  );

  assign write_err_slot = resp_owner;

  // Writes per step: sealed runs until their response, or until skipped
  always_comb begin
    sealed_now = '0;
    for (int s = 0; s < QUEUE; s++) begin
      for (int d = 0; d < DESTS; d++) begin
        if (seal[d] && (run_owner[d] == 1'(s))) begin
          sealed_now[s] = sealed_now[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_pending   <= '0;
      slot_last_seen <= '0;
    end else begin
      for (int s = 0; s < QUEUE; s++) begin
        slot_pending[s] <= slot_pending[s] + sealed_now[s] -
            PENDING_W'(skip_valid && (skip_owner == 1'(s))) -
            PENDING_W'(resp_valid && (resp_owner == 1'(s)));
        if (in_done && in_last && (in_owner == 1'(s))) begin
          slot_last_seen[s] <= 1'b1;
        end
        if (slot_new[s]) begin
          slot_last_seen[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < QUEUE; s++) begin : g_idle
    assign slot_write_idle[s] = (slot_pending[s] == '0) && !slot_held[s] &&
                                !(in_valid && (in_owner == 1'(s))) &&
                                !(open_valid[D_H] && (open_owner[D_H] == 1'(s))) &&
                                !(open_valid[D_OUT] && (open_owner[D_OUT] == 1'(s))) &&
                                !(open_valid[D_C] && (open_owner[D_C] == 1'(s)));
  end

endmodule
