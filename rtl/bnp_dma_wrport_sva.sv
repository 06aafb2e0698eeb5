// Bound checks of the DMA write ports: buffer use and write data framing
module bnp_dma_wrport_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       read_en,
    input logic       flushing,
    input logic [8:0] used,
    input logic       take,
    input logic       data_last,
    input logic       skip,
    input logic       burst_end,
    input logic       request_end
);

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
    .request_end(filling.last)
);
