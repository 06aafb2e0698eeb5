// Balanced adder tree of the MAC array: N signed inputs of IN_W bits, added in pairs
// level by level, each level one bit wider than the one before, so the sum of
// IN_W + log2(N) bits comes out of log2(N) narrow adder levels. Combinational; the
// array registers around it. N = 1 passes its input through.
module bnp_mac_tree #(
    parameter int N = 4,
    parameter int IN_W = 16,
    localparam int LEVELS = $clog2(N),
    localparam int OUT_W = IN_W + LEVELS
) (
    input logic [N-1:0][IN_W-1:0] in,
    output logic [OUT_W-1:0] sum
);

  if ((1 << LEVELS) != N) begin : g_bad_n
    $error("bnp_mac_tree: N = %0d is not a power of two", N);
  end

  // Level l holds N >> l values of IN_W + l bits
  for (genvar l = 0; l <= LEVELS; l++) begin : g_lvl
    localparam int CNT = N >> l;
    localparam int W = IN_W + l;
    logic [CNT-1:0][W-1:0] v;
    if (l == 0) begin : g_in
      assign v = in;
    end else begin : g_add
      for (genvar k = 0; k < CNT; k++) begin : g_pair
        assign v[k] = W'($signed(g_lvl[l-1].v[2*k])) + W'($signed(g_lvl[l-1].v[2*k+1]));
      end
    end
  end

  assign sum = g_lvl[LEVELS].v[0];

endmodule
