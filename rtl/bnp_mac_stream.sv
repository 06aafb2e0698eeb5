// One stream of the MAC array: the lane products, the two-stage balanced adder tree
// and the input and recurrent accumulators. Keeping each stream in its own module lets
// synthesis map the array in 64 pieces instead of one netlist that is too large for it.
module bnp_mac_stream
  import bnp_pkg::*;
(
    input logic clk,
    input logic [LANES-1:0][W8_W-1:0] weight,
    input logic [LANES-1:0][W8_W-1:0] operand,
    input logic acc_keep,
    input logic acc_add_x,
    input logic acc_add_h,
    output logic [ACC_W-1:0] acc_x,
    output logic [ACC_W-1:0] acc_h
);

  localparam int PROD_W = 2 * W8_W;
  localparam int SUM_W = PROD_W + LANE_W;
  // The first stage adds the lanes of each part, the second the parts, each in a
  // balanced tree of at most two adder levels at full size.
  localparam int TREE_PARTS = (LANES < 4) ? LANES : 4;
  localparam int PART_LANES = LANES / TREE_PARTS;
  localparam int PART_W = PROD_W + $clog2(PART_LANES);

  logic [TREE_PARTS-1:0][PART_LANES-1:0][PROD_W-1:0] product;
  logic [TREE_PARTS-1:0][PART_W-1:0] partial;
  logic [TREE_PARTS-1:0][PART_W-1:0] partial_next;
  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] total_next;
  logic [ACC_W-1:0] addend;

  // Multiply
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      product[j/PART_LANES][j%PART_LANES] <= PROD_W'($signed(weight[j]) * $signed(operand[j]));
    end
  end

  // Tree
  for (genvar p = 0; p < TREE_PARTS; p++) begin : g_part
    bnp_mac_tree #(
        .N   (PART_LANES),
        .IN_W(PROD_W)
    ) u_lanes (
        .in (product[p]),
        .sum(partial_next[p])
    );
  end

  bnp_mac_tree #(
      .N   (TREE_PARTS),
      .IN_W(PART_W)
  ) u_parts (
      .in (partial),
      .sum(total_next)
  );

  always_ff @(posedge clk) begin
    partial <= partial_next;
    total   <= total_next;
  end

  // Accumulate, one 32-bit add: a cleared accumulator adds from zero, a part the group
  // does not feed adds zero
  assign addend = ACC_W'($signed(total));

  always_ff @(posedge clk) begin
    acc_x <= (acc_keep ? acc_x : '0) + (acc_add_x ? addend : '0);
    acc_h <= (acc_keep ? acc_h : '0) + (acc_add_h ? addend : '0);
  end

endmodule
