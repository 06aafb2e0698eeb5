// Group queue rules of one row engine
module bnp_wdec_queue_sva #(
    parameter int DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_we,
    input logic [1:0][$clog2(DEPTH)-2:0] bank_waddr,
    input logic [1:0] bank_re,
    input logic [$clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0] stored_total,
    input logic [1:0] push_ram,
    input logic room
);

  // A macro bank returns undefined data on a read of the word written in the same cycle
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_bank_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(bank_we[b] && bank_re[b] && (bank_waddr[b] == rd_ptr[$clog2(DEPTH)-1:1])));
  end

  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_total) <= DEPTH);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   room |-> 32'(stored_total) + 2 <= DEPTH);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (push_ram != '0) |-> 32'(stored_total) + 32'(push_ram[0]) + 32'(push_ram[1]) <= DEPTH);

endmodule

bind bnp_wdec_queue bnp_wdec_queue_sva #(
    .DEPTH(DEPTH)
) u_wdec_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_we(bank_we),
    .bank_waddr(bank_waddr),
    .bank_re(bank_re),
    .rd_ptr(rd_ptr),
    .stored_total(stored_total),
    .push_ram(push_ram),
    .room(room)
);
