// Scales a 24-bit recurrent part by a GRU r value (Q14, from 0 to 1.0) with round to
// nearest even. Because r never exceeds 1.0 the result always fits 24 bits, so there
// is no saturation. Two register stages, both advancing with enable.
module bnp_act_rscale
  import bnp_pkg::*;
(
    input  logic                        clk,
    input  logic                        enable,
    input  logic signed [    MID_W-1:0] value,
    input  logic signed [ACT_OUT_W-1:0] scale,
    output logic signed [    MID_W-1:0] result
);

  localparam int FRAC = ACT_OUT_FRAC;
  localparam int LOW_W = FRAC + ACT_OUT_W;
  localparam int HIGH_W = MID_W - FRAC + ACT_OUT_W;

  // Partial products, split at the rounding point
  logic [LOW_W-1:0] low_1;
  logic signed [HIGH_W-1:0] high_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      low_1  <= LOW_W'(value[FRAC-1:0]) * LOW_W'(scale[FRAC:0]);
      high_1 <= HIGH_W'($signed(value[MID_W-1:FRAC]) * scale);
    end
  end

  // The round-up decision is the carry into the sum of the two parts
  logic round_up;

  assign round_up = low_1[FRAC-1] && ((|low_1[FRAC-2:0]) || (high_1[0] ^ low_1[FRAC]));

  always_ff @(posedge clk) begin
    if (enable) begin
      result <= MID_W'(high_1 + HIGH_W'(low_1[LOW_W-1:FRAC]) + HIGH_W'(round_up));
    end
  end

endmodule
