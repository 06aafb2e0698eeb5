// Requantization of a signed value by an unsigned 16-bit multiplier and a right shift
// with round to nearest even, saturated to 24 bits. A 32-bit value is multiplied as
// two 16x16 partial products, while a value of at most 16 bits (the output
// requantizations) needs only one. We shift in a coarse and a fine step and round from
// the bits shifted out. The five register stages all advance with enable.
module bnp_act_rq
  import bnp_pkg::*;
#(
    parameter int VALUE_W = ACC_W
) (
    input  logic                      clk,
    input  logic                      enable,
    input  logic signed [VALUE_W-1:0] value,
    input  logic        [ MULT_W-1:0] mult,
    input  logic        [SHIFT_W-1:0] shift,
    output logic signed [  MID_W-1:0] result
);

  localparam int HALF_W = MULT_W;
  localparam int PROD_W = VALUE_W + MULT_W;
  localparam int EXT_W = 1 << SHIFT_W;
  localparam int COARSE_W = SHIFT_W - 3;
  localparam int KEEP_W = MID_W + 7;
  localparam logic signed [MID_W-1:0] MID_MAX = {1'b0, {(MID_W - 1) {1'b1}}};
  localparam logic signed [MID_W-1:0] MID_MIN = {1'b1, {(MID_W - 1) {1'b0}}};

  logic signed [PROD_W-1:0] product_2;
  logic [SHIFT_W-1:0] shift_1;
  logic [SHIFT_W-1:0] shift_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      shift_1 <= shift;
      shift_2 <= shift_1;
    end
  end

  if (VALUE_W > HALF_W) begin : g_split
    // Partial products
    logic [2*HALF_W-1:0] low_1;
    logic signed [PROD_W-HALF_W-1:0] high_1;

    always_ff @(posedge clk) begin
      if (enable) begin
        low_1  <= (2 * HALF_W)'(value[HALF_W-1:0]) * (2 * HALF_W)'(mult);
        high_1 <= (PROD_W - HALF_W)'($signed(value[VALUE_W-1:HALF_W]) * $signed({1'b0, mult}));
      end
    end

    // Full product; the low half passes straight through
    always_ff @(posedge clk) begin
      if (enable) begin
        product_2 <= {high_1 + (PROD_W - HALF_W)'(low_1[2*HALF_W-1:HALF_W]), low_1[HALF_W-1:0]};
      end
    end
  end else begin : g_single
    logic signed [PROD_W-1:0] product_1;

    always_ff @(posedge clk) begin
      if (enable) begin
        product_1 <= value * $signed({1'b0, mult});
        product_2 <= product_1;
      end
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

  // After the coarse shift only the low KEEP_W bits reach the result, so the bits
  // above them are reduced to one flag that says whether they are all copies of the
  // sign. When they are not, the result saturates towards the sign.
  logic signed [PROD_W-1:0] coarse;
  logic [KEEP_W-1:0] coarse_3;
  logic sign_3;
  logic wide_3;
  logic [2:0] fine_3;
  logic round_3;
  logic sticky_3;

  assign coarse = product_2 >>> {shift_2[SHIFT_W-1-:COARSE_W], 3'b000};

  always_ff @(posedge clk) begin
    if (enable) begin
      coarse_3 <= coarse[KEEP_W-1:0];
      sign_3   <= coarse[PROD_W-1];
      wide_3   <= coarse[PROD_W-1:KEEP_W] != '0 && !(&coarse[PROD_W-1:KEEP_W]);
      fine_3   <= shift_2[2:0];
      round_3  <= round_bit;
      sticky_3 <= |(extended & below_round);
    end
  end

  // Fine shift, rails and round-up decision, ties to even. A quotient at the upper
  // rail stays there after the round-up, so the rails are decided before the
  // increment.
  logic [KEEP_W-1:0] fine;
  logic [MID_W-1:0] quotient_4;
  logic above_4;
  logic below_4;
  logic round_up_4;

  assign fine = KEEP_W'($signed({sign_3, coarse_3}) >>> fine_3);

  always_ff @(posedge clk) begin
    if (enable) begin
      quotient_4 <= fine[MID_W-1:0];
      above_4 <= !sign_3 && (wide_3 || fine[KEEP_W-1:MID_W-1] != '0 || &fine[MID_W-2:0]);
      below_4 <= sign_3 && (wide_3 || !(&fine[KEEP_W-1:MID_W-1]));
      round_up_4 <= round_3 && (sticky_3 || coarse_3[$clog2(KEEP_W)'(fine_3)]);
    end
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    if (enable) begin
      if (above_4) begin
        result <= MID_MAX;
      end else if (below_4) begin
        result <= MID_MIN;
      end else begin
        result <= quotient_4 + MID_W'(round_up_4);
      end
    end
  end

endmodule
