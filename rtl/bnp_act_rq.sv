// Requantization of a signed 32-bit value by an unsigned 16-bit multiplier and a right
// shift with round to nearest even, saturated to 24 bits. We split the product into
// two 16x16 partial products, shift in a coarse and a fine step and round from the
// bits shifted out. The five register stages all advance with enable.
module bnp_act_rq
  import bnp_pkg::*;
(
    input  logic                      clk,
    input  logic                      enable,
    input  logic signed [  ACC_W-1:0] value,
    input  logic        [ MULT_W-1:0] mult,
    input  logic        [SHIFT_W-1:0] shift,
    output logic signed [  MID_W-1:0] result
);

  localparam int HALF_W = ACC_W / 2;
  localparam int PROD_W = ACC_W + MULT_W;
  localparam int EXT_W = 1 << SHIFT_W;
  localparam int COARSE_W = SHIFT_W - 3;
  localparam logic signed [MID_W-1:0] MID_MAX = {1'b0, {(MID_W - 1) {1'b1}}};
  localparam logic signed [MID_W-1:0] MID_MIN = {1'b1, {(MID_W - 1) {1'b0}}};

  // Partial products
  logic [ACC_W-1:0] low_1;
  logic signed [ACC_W-1:0] high_1;
  logic [SHIFT_W-1:0] shift_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      low_1   <= ACC_W'(value[HALF_W-1:0]) * ACC_W'(mult);
      high_1  <= ACC_W'($signed(value[ACC_W-1:HALF_W]) * $signed({1'b0, mult}));
      shift_1 <= shift;
    end
  end

  // Full product; the low half passes straight through
  logic signed [PROD_W-1:0] product_2;
  logic [SHIFT_W-1:0] shift_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      product_2 <= {high_1 + ACC_W'(low_1[ACC_W-1:HALF_W]), low_1[HALF_W-1:0]};
      shift_2   <= shift_1;
    end
  end

  // Coarse shift by whole bytes, round bit and sticky bits of the full shift
  logic signed [EXT_W-1:0] extended;
  logic [EXT_W-1:0] below_round;
  logic round_bit;

  assign extended  = EXT_W'(product_2);
  assign round_bit = (shift_2 != '0) && extended[shift_2-SHIFT_W'(1)];

  always_comb begin
    for (int bit_index = 0; bit_index < EXT_W; bit_index++) begin
      below_round[bit_index] = bit_index + 1 < int'(shift_2);
    end
  end

  logic signed [PROD_W-1:0] coarse_3;
  logic [2:0] fine_3;
  logic round_3;
  logic sticky_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      coarse_3 <= product_2 >>> {shift_2[SHIFT_W-1-:COARSE_W], 3'b000};
      fine_3   <= shift_2[2:0];
      round_3  <= round_bit;
      sticky_3 <= |(extended & below_round);
    end
  end

  // Fine shift and round-up decision, ties to even
  logic signed [PROD_W-1:0] quotient_4;
  logic round_up_4;

  always_ff @(posedge clk) begin
    if (enable) begin
      quotient_4 <= coarse_3 >>> fine_3;
      round_up_4 <= round_3 && (sticky_3 || coarse_3[SHIFT_W'(fine_3)]);
    end
  end

  // Round and saturate. A quotient at the upper rail stays there after the round-up,
  // so the rails are decided before the increment.
  logic at_or_above_max;
  logic below_min;

  assign at_or_above_max = !quotient_4[PROD_W-1] &&
      (quotient_4[PROD_W-2:MID_W-1] != '0 || &quotient_4[MID_W-2:0]);
  assign below_min = quotient_4[PROD_W-1] && !(&quotient_4[PROD_W-2:MID_W-1]);

  always_ff @(posedge clk) begin
    if (enable) begin
      if (at_or_above_max) begin
        result <= MID_MAX;
      end else if (below_min) begin
        result <= MID_MIN;
      end else begin
        result <= quotient_4[MID_W-1:0] + MID_W'(round_up_4);
      end
    end
  end

endmodule
