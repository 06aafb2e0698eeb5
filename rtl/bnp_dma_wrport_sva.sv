// Bound checks of the DMA write ports: buffer use, write data framing, and the window
// bounds of every burst with its data in
module bnp_dma_wrport_sva
  import bnp_pkg::*;
  import bnp_dma_window_pkg::*;
#(
    parameter int DEPTH = 8,
    localparam int PTR_W = $clog2(DEPTH)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       read_en,
    input logic       flushing,
    input logic [8:0] used,
    input logic       take,
    input logic       data_last,
    input logic       skip,
    input logic       burst_end,
    input logic       request_end,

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
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_denied |-> contained(head_ghost, head_addr, head_beats_m1));

  // the drain side reads only buffered beats
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> used != '0);

  // nothing is read from a buffer emptied by a memory-side reset
  a_flush_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |-> !read_en);

  // beats are skipped only while the feed reads none
  a_skip_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> !read_en);
  // data_last marks exactly the last beat of each request
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> data_last == (burst_end && request_end));

endmodule

bind bnp_dma_wrport bnp_dma_wrport_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_en    (read_en),
    .flushing   (flushing),
    .used       (9'(used)),
    .take       (take),
    .data_last  (port.data_last),
    .skip       (skip),
    .burst_end  (filling_pop),
    .request_end(filling.last),
    .split_ghost(u_split.u_window_sva.head_ghost),
    .write_ptr(u_ready.write_ptr),
    .read_ptr(u_ready.read_ptr),
    .head_valid(head_valid),
    .head_addr(ready_head.addr),
    .head_beats_m1(ready_head.beats_m1),
    .head_denied(ready_head.denied),
    .head_ghost()
);
