// Checks of bnp_cell_skid, bound into every instance.
module bnp_cell_skid_sva
  import bnp_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_ready,
    input logic       out_valid,
    input logic       out_pop,
    input logic       push,
    input logic       pop,
    input logic [1:0] count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_count_bound :
  assert property (count <= 2'd2);

  a_ready_means_room :
  assert property (in_ready |-> count < 2'd2 || pop);

  a_ready_when_empty :
  assert property ($past(rst_n) && count == '0 |-> in_ready);

  a_push_is_transfer :
  assert property (push == (in_valid && in_ready));

  a_pop_only_filled :
  assert property (pop |-> count != '0);

  a_pop_only_valid :
  assert property (out_pop |-> out_valid);

  a_count_tracks :
  assert property (count == $past(count) + 2'($past(push)) - 2'($past(pop)) || $past(!rst_n));

endmodule

bind bnp_cell_skid bnp_cell_skid_sva u_skid_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_pop(out_pop),
    .push(push),
    .pop(pop),
    .count(count_q)
);
