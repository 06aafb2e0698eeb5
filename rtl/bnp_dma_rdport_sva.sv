// Bound checks of the DMA read ports: one beat source at a time, no stray beats
module bnp_dma_rdport_sva (
    input logic clk,
    input logic rst_n,
    input logic deliver,
    input logic refuse_active,
    input logic drop,
    input logic flushing,
    input logic flush_start,
    input logic taken,
    input logic r_hit,
    input logic issued_empty
);

  // error beats never meet bus beats of the same client
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({deliver, refuse_active, drop}));

  // the memory returns nothing for bursts dropped at a memory-side reset
  a_no_beat_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) r_hit |-> !flushing);

  // no request is taken while the port answers a memory-side reset, and one taken at
  // its first edge is answered with the rest
  a_no_take_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> !flushing);
  a_take_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_start && taken |=> flushing);

  // every bus beat belongs to a burst we sent
  a_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_hit |-> !issued_empty);

endmodule

bind bnp_dma_rdport bnp_dma_rdport_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .deliver      (deliver),
    .refuse_active(refuse_active),
    .drop         (drop),
    .flushing     (flushing),
    .flush_start  (flush_start),
    .taken        (open_valid),
    .r_hit        (r_hit),
    .issued_empty (issued_empty)
);
