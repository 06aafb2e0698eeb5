// Round-robin pick among requesters, starting after the last winner
module bnp_dma_rr #(
    parameter int N = 4,
    localparam int INDEX_W = $clog2(N)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         enable,
    output logic [N-1:0] grant
);

  logic [INDEX_W-1:0] last;
  logic [INDEX_W-1:0] winner;
  logic               found;

  always_comb begin
    grant  = '0;
    winner = last;
    found  = 1'b0;
    for (int offset = 1; offset <= N; offset++) begin
      int index;
      index = int'(last) + offset;
      if (index >= N) begin
        index = index - N;
      end
      if (!found && request[index]) begin
        found  = 1'b1;
        winner = INDEX_W'(index);
      end
    end
    if (found && enable) begin
      grant[winner] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= INDEX_W'(N - 1);
    end else if (found && enable) begin
      last <= winner;
    end
  end

endmodule
