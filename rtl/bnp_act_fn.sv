// Sigmoid or tanh of a Q12 input as a Q14 output. We look up the segment of |a| in
// the 128-entry table, interpolate linearly inside it and mirror the result for
// negative inputs. The five register stages all advance with enable, so a caller
// that stalls its own pipeline keeps this one aligned with it.
module bnp_act_fn
  import bnp_pkg::*;
(
    input  logic                        clk,
    input  logic                        enable,
    input  logic                        tanh_sel,
    input  logic signed [ ACT_IN_W-1:0] a,
    output logic signed [ACT_OUT_W-1:0] y
);

  localparam int INDEX_W = $clog2(ACT_SEGMENTS);
  localparam int BASE_W = ACT_OUT_FRAC + 1;
  localparam int DELTA_W = 11;
  localparam int PROD_W = DELTA_W + ACT_SEG_SHIFT;
  localparam int KEPT_W = PROD_W - ACT_SEG_SHIFT + 1;

  // Magnitude and segment
  logic [ACT_IN_W-1:0] magnitude;
  logic [ INDEX_W-1:0] index;

  assign magnitude = a[ACT_IN_W-1] ? ACT_IN_W'(-a) : ACT_IN_W'(a);
  assign index = magnitude[ACT_IN_W-1] ? INDEX_W'(ACT_SEGMENTS - 1) :
      magnitude[ACT_SEG_SHIFT+:INDEX_W];

  logic [INDEX_W-1:0] index_1;
  logic [ACT_SEG_SHIFT-1:0] frac_1;
  logic negative_1;
  logic tanh_1;

  always_ff @(posedge clk) begin
    if (enable) begin
      index_1 <= index;
      frac_1 <= magnitude[ACT_SEG_SHIFT-1:0];
      negative_1 <= a[ACT_IN_W-1];
      tanh_1 <= tanh_sel;
    end
  end

  // Table read
  logic [ BASE_W-1:0] base;
  logic [DELTA_W-1:0] delta;

  bnp_act_table u_table (
      .tanh_sel(tanh_1),
      .index(index_1),
      .base(base),
      .delta(delta)
  );

  logic [BASE_W-1:0] base_2;
  logic [DELTA_W-1:0] delta_2;
  logic [ACT_SEG_SHIFT-1:0] frac_2;
  logic negative_2;
  logic tanh_2;

  always_ff @(posedge clk) begin
    if (enable) begin
      base_2 <= base;
      delta_2 <= delta;
      frac_2 <= frac_1;
      negative_2 <= negative_1;
      tanh_2 <= tanh_1;
    end
  end

  // Slope times offset
  logic [BASE_W-1:0] base_3;
  logic [KEPT_W-1:0] product_3;
  logic negative_3;
  logic tanh_3;

  always_ff @(posedge clk) begin
    if (enable) begin
      base_3 <= base_2;
      product_3 <= KEPT_W'((PROD_W'(delta_2) * PROD_W'(frac_2)) >> (ACT_SEG_SHIFT - 1));
      negative_3 <= negative_2;
      tanh_3 <= tanh_2;
    end
  end

  // Interpolate. Adding half a step before the shift carries into the result
  // exactly when the top dropped bit of the product is set.
  logic [BASE_W-1:0] sum;
  logic [BASE_W-1:0] magnitude_4;
  logic negative_4;
  logic tanh_4;

  assign sum = base_3 + BASE_W'(product_3[KEPT_W-1:1]) + BASE_W'(product_3[0]);

  always_ff @(posedge clk) begin
    if (enable) begin
      magnitude_4 <= sum;
      negative_4 <= negative_3;
      tanh_4 <= tanh_3;
    end
  end

  // Mirror for negative inputs
  logic signed [ACT_OUT_W-1:0] positive;
  logic signed [ACT_OUT_W-1:0] mirrored;

  assign positive = ACT_OUT_W'(magnitude_4);
  assign mirrored = tanh_4 ? -positive : ACT_OUT_W'(ACT_ONE) - positive;

  always_ff @(posedge clk) begin
    if (enable) begin
      y <= negative_4 ? mirrored : positive;
    end
  end

endmodule
