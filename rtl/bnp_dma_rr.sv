// Round-robin pick among requesters, starting after the last winner
module bnp_dma_rr #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         enable,
    output logic [N-1:0] grant
);

  // requesters above the last winner go first, then the lowest of all
  logic [N-1:0] after_last;
  logic [N-1:0] upper;
  logic [N-1:0] pick;

  assign upper = request & after_last;
  assign pick  = (upper != '0) ? (upper & (~upper + 1'b1)) : (request & (~request + 1'b1));
  assign grant = enable ? pick : '0;

  // A win by the highest requester wraps the order, so no one is above it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last <= '0;
    end else if (grant != '0) begin
      after_last <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
