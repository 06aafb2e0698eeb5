// Checker for bnp_host_fifo: no push when full, no pop when empty
module bnp_host_fifo_sva #(
    parameter int DEPTH = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic                       full,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (push |-> !full || pop);
  a_no_underflow :
  assert property (pop |-> !empty);
  a_count_bound :
  assert property (count <= ($clog2(DEPTH + 1))'(DEPTH));
  a_count_step :
  assert property (##1 count == $past(count) + $past(push) - $past(pop));

endmodule

bind bnp_host_fifo bnp_host_fifo_sva #(
    .DEPTH(DEPTH)
) u_host_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
