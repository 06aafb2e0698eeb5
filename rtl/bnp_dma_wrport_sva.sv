// Bound checks of the DMA write ports: buffer use, write data framing, and the window
// bounds of every burst with its data in
module bnp_dma_wrport_sva
  import bnp_pkg::*;
  import bnp_dma_window_pkg::*;
#(
    parameter int DEPTH = 8,
    // bnp_dma keeps the write ports' default buffer size
    parameter int BUFFER_ROWS = 64,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int BEAT_PTR_W = $clog2(2 * BUFFER_ROWS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  read_en,
    input logic                  flushing,
    input logic                  flush_start,
    input logic                  taken,
    input logic [           8:0] used,
    input logic                  store,
    input logic [BEAT_PTR_W-1:0] fill_ptr,
    input logic [BEAT_PTR_W-1:0] drain_ptr,
    input logic                  drain_turn,
    input logic                  take,
    input logic                  data_last,
    input logic                  intake_empty,
    input logic                  fill,
    input logic                  skip,
    input logic                  burst_end,
    input logic                  request_end,

    input logic [GHOST_W-1:0] split_ghost,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr,
    input logic               head_valid,
    input logic [ ADDR_W-1:0] head_addr,
    input logic [BURST_W-1:0] head_beats_m1,
    input logic               head_denied,

    output logic [GHOST_W-1:0] head_ghost
);

  logic [GHOST_W-1:0] ghost[DEPTH];

  always_ff @(posedge clk) begin
    if (burst_end) begin
      ghost[write_ptr] <= split_ghost;
    end
  end

  assign head_ghost = ghost[read_ptr];

  // a burst with its data in keeps the window that admitted it
  a_head_window :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_denied |-> contained(
      head_ghost, head_addr, head_beats_m1
  ));

  // the drain side reads only buffered beats
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> used != '0);

  // nothing is read from a buffer emptied by a memory-side reset
  a_flush_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |-> !read_en);

  // no request is taken while the port answers a memory-side reset, and one taken at
  // its first edge is answered with the rest
  a_no_take_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> !flushing);
  a_take_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_start && taken |=> flushing);

  // A store and a read never meet in one bank, because a single-port bank would
  // serve the store and lose the read.
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(store && read_en && fill_ptr[0] == drain_ptr[0]));

  // the feed reads a bank only on its turn, and a store takes the other bank
  a_drain_turn :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> drain_ptr[0] == drain_turn);
  a_fill_turn :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> fill_ptr[0] != drain_turn);

  // the fill level matches the pointers and never exceeds the buffer
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= 9'(2 * BUFFER_ROWS));
  a_used_ptrs :
  assert property (@(posedge clk) disable iff (!rst_n) BEAT_PTR_W'(used) == fill_ptr - drain_ptr);

  // beats are skipped only while the feed reads none
  a_skip_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> !read_en);
  // data_last of each beat, kept while the beat waits in the intake queue
  logic       intake_push;
  logic       intake_pop;
  logic [1:0] last_slot;
  logic       last_write;
  logic       last_read;
  logic       fill_last;

  assign intake_push = take && !(intake_empty && fill);
  assign intake_pop  = fill && !intake_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write <= 1'b0;
      last_read  <= 1'b0;
    end else begin
      if (intake_push) begin
        last_slot[last_write] <= data_last;
        last_write <= !last_write;
      end
      if (intake_pop) begin
        last_read <= !last_read;
      end
    end
  end

  assign fill_last = intake_empty ? data_last : last_slot[last_read];

  // data_last marks exactly the last beat of each request
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill |-> fill_last == (burst_end && request_end));

endmodule

// Bound in bnp_dma, one per write client, to reach the ghost of the client's split
`define BNP_DMA_WRPORT_SVA(CLIENT, PORT) \
  bind bnp_dma bnp_dma_wrport_sva u_``CLIENT``_sva ( \
      .clk          (clk), \
      .rst_n        (rst_n), \
      .read_en      (u_``CLIENT``.read_en), \
      .flushing     (u_``CLIENT``.flushing), \
      .flush_start  (flush_start), \
      .taken        (PORT.req_valid && PORT.req_ready), \
      .used         (9'(u_``CLIENT``.used)), \
      .store        (u_``CLIENT``.store), \
      .fill_ptr     (u_``CLIENT``.fill_ptr), \
      .drain_ptr    (u_``CLIENT``.drain_ptr), \
      .drain_turn   (u_``CLIENT``.drain_turn), \
      .take         (u_``CLIENT``.take), \
      .data_last    (PORT.data_last), \
      .intake_empty (u_``CLIENT``.intake_empty), \
      .fill         (u_``CLIENT``.fill), \
      .skip         (u_``CLIENT``.skip), \
      .burst_end    (u_``CLIENT``.filling_pop), \
      .request_end  (u_``CLIENT``.filling.last), \
      .split_ghost  (u_``CLIENT``_window_sva.head_ghost), \
      .write_ptr    (u_``CLIENT``.u_ready.write_ptr), \
      .read_ptr     (u_``CLIENT``.u_ready.read_ptr), \
      .head_valid   (u_``CLIENT``.head_valid), \
      .head_addr    (u_``CLIENT``.ready_head.addr), \
      .head_beats_m1(u_``CLIENT``.ready_head.beats_m1), \
      .head_denied  (u_``CLIENT``.ready_head.denied), \
      .head_ghost   () \
  );

`BNP_DMA_WRPORT_SVA(state_wr, st_wr)
`BNP_DMA_WRPORT_SVA(cpl, cpl_wr)

`undef BNP_DMA_WRPORT_SVA
