// Bound checks of the DMA FIFOs: no overflow, no underflow
module bnp_dma_fifo_sva (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop));
  a_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

endmodule

bind bnp_dma_fifo bnp_dma_fifo_sva u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
