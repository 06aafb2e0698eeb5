// Round-robin arbiter over a small request vector, starting after the last grant
module bnp_fetch_arb #(
    parameter  int N = 4,
    localparam int W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance,
    output logic grant_valid,
    output logic [W-1:0] grant
);
  logic [W-1:0] last;
  logic found;

  always_comb begin
    grant_valid = request != '0;
    grant = '0;
    found = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (!found && request[i] && W'(i) > last) begin
        grant = W'(i);
        found = 1'b1;
      end
    end
    for (int i = 0; i < N; i++) begin
      if (!found && request[i]) begin
        grant = W'(i);
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last <= W'(N - 1);
    end else if (advance && grant_valid) begin
      last <= grant;
    end
  end

endmodule
