// One stream lane of the activation unit: both requantizations, the side path of GRU
// r rows, the scaling by r, the saturating add, sigmoid or tanh and the output
// requantization. The unit's item pipeline supplies each stage's control as the
// chunk reaches it, and every register advances with enable.
module bnp_act_lane
  import bnp_pkg::*;
  import bnp_act_pkg::*;
(
    input  logic                        clk,
    input  logic                        enable,
    input  logic signed [    ACC_W-1:0] sx,
    input  logic signed [    ACC_W-1:0] sh,
    input  logic        [   MULT_W-1:0] x_mult,
    input  logic        [  SHIFT_W-1:0] x_shift,
    input  logic        [   MULT_W-1:0] h_mult,
    input  logic        [  SHIFT_W-1:0] h_shift,
    input  logic                        r_write,
    input  logic        [  CHUNK_W-1:0] r_write_chunk,
    input  logic                        scale_by_r,
    input  logic        [  CHUNK_W-1:0] scale_chunk,
    input  logic                        relu,
    input  logic                        tanh_sel,
    input  logic                        pass_linear,
    input  logic        [   MULT_W-1:0] out_mult,
    input  logic        [  SHIFT_W-1:0] out_shift,
    input  logic                        gate_row,
    output logic        [ACT_OUT_W-1:0] value
);

  localparam int SUM_W = MID_W + 1;
  localparam logic signed [ACT_IN_W-1:0] ACT_MAX = (1 <<< (ACT_IN_W - 1)) - 1;
  localparam logic signed [W8_W-1:0] INT8_MAX = (1 <<< (W8_W - 1)) - 1;

  logic signed [MID_W-1:0] qx;
  logic signed [MID_W-1:0] qh;
  logic signed [MID_W-1:0] qh_gated;
  logic signed [MID_W-1:0] qx_delay[ST_PARTS+1:ST_GATED];
  logic signed [MID_W-1:0] qh_scale_in;
  logic signed [ACT_OUT_W-1:0] gate_scale;
  logic signed [SUM_W-1:0] r_sum;
  logic signed [ACT_IN_W-1:0] r_in;
  logic signed [ACT_OUT_W-1:0] r_activated;
  logic signed [SUM_W-1:0] pre_sum;
  logic signed [ACT_IN_W-1:0] act_in;
  logic signed [W8_W-1:0] linear;
  logic signed [W8_W-1:0] linear_delay[ST_CLAMP+1:ST_ACT];
  logic signed [ACT_OUT_W-1:0] activated;
  logic signed [ACT_OUT_W-1:0] scale_in;
  logic signed [MID_W-1:0] scaled;
  logic [ACT_CHUNKS-1:0][ACT_OUT_W-1:0] r_value;

  // Input and recurrent parts
  bnp_act_rq u_rq_x (
      .clk(clk),
      .enable(enable),
      .value(sx),
      .mult(x_mult),
      .shift(x_shift),
      .result(qx)
  );

  bnp_act_rq u_rq_h (
      .clk(clk),
      .enable(enable),
      .value(sh),
      .mult(h_mult),
      .shift(h_shift),
      .result(qh)
  );

  // Side path of r rows: add, saturate and sigmoid without the scaling
  always_ff @(posedge clk) begin
    if (enable) begin
      r_sum <= SUM_W'(qx) + SUM_W'(qh);
      if (r_sum > SUM_W'(ACT_MAX)) begin
        r_in <= ACT_MAX;
      end else if (r_sum < -SUM_W'(ACT_MAX)) begin
        r_in <= -ACT_MAX;
      end else begin
        r_in <= ACT_IN_W'(r_sum);
      end
    end
  end

  bnp_act_fn u_fn_r (
      .clk(clk),
      .enable(enable),
      .tanh_sel(1'b0),
      .a(r_in),
      .y(r_activated)
  );

  always_ff @(posedge clk) begin
    if (enable && r_write) begin
      r_value[r_write_chunk] <= r_activated;
    end
  end

  // GRU n scales its recurrent part by r; every other row passes through as 1.0
  if (ST_SCALE > ST_PARTS) begin : g_qh_delay
    logic signed [MID_W-1:0] qh_delay[ST_PARTS+1:ST_SCALE];

    always_ff @(posedge clk) begin
      if (enable) begin
        qh_delay[ST_PARTS+1] <= qh;
        for (int stage = ST_PARTS + 2; stage <= ST_SCALE; stage++) begin
          qh_delay[stage] <= qh_delay[stage-1];
        end
      end
    end

    assign qh_scale_in = qh_delay[ST_SCALE];
  end else begin : g_qh_now
    assign qh_scale_in = qh;
  end

  assign gate_scale = scale_by_r ? r_value[scale_chunk] : ACT_OUT_W'(ACT_ONE);

  bnp_act_rscale u_rscale (
      .clk(clk),
      .enable(enable),
      .value(qh_scale_in),
      .scale(gate_scale),
      .result(qh_gated)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      qx_delay[ST_PARTS+1] <= qx;
      for (int stage = ST_PARTS + 2; stage <= ST_GATED; stage++) begin
        qx_delay[stage] <= qx_delay[stage-1];
      end
    end
  end

  // Add and saturate once
  always_ff @(posedge clk) begin
    if (enable) begin
      pre_sum <= SUM_W'(qx_delay[ST_GATED]) + SUM_W'(qh_gated);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (pre_sum > SUM_W'(ACT_MAX)) begin
        act_in <= ACT_MAX;
      end else if (pre_sum < -SUM_W'(ACT_MAX)) begin
        act_in <= -ACT_MAX;
      end else begin
        act_in <= ACT_IN_W'(pre_sum);
      end

      if (pre_sum > SUM_W'(INT8_MAX)) begin
        linear <= INT8_MAX;
      end else if (pre_sum < 0 && relu) begin
        linear <= '0;
      end else if (pre_sum < -SUM_W'(INT8_MAX) - 1) begin
        linear <= -INT8_MAX - 1;
      end else begin
        linear <= W8_W'(pre_sum);
      end
    end
  end

  // Sigmoid or tanh
  bnp_act_fn u_fn (
      .clk(clk),
      .enable(enable),
      .tanh_sel(tanh_sel),
      .a(act_in),
      .y(activated)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      linear_delay[ST_CLAMP+1] <= linear;
      for (int stage = ST_CLAMP + 2; stage <= ST_ACT; stage++) begin
        linear_delay[stage] <= linear_delay[stage-1];
      end
    end
  end

  // Output requantization of FC rows; the others pass through as 1.0
  assign scale_in = pass_linear ? ACT_OUT_W'(linear_delay[ST_ACT]) : activated;

  bnp_act_rq #(
      .VALUE_W(ACT_OUT_W)
  ) u_rq_out (
      .clk(clk),
      .enable(enable),
      .value(scale_in),
      .mult(out_mult),
      .shift(out_shift),
      .result(scaled)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      if (gate_row) begin
        value <= ACT_OUT_W'(scaled);
      end else if (scaled > MID_W'(INT8_MAX)) begin
        value <= ACT_OUT_W'(INT8_MAX);
      end else if (scaled < -MID_W'(INT8_MAX) - 1) begin
        value <= -ACT_OUT_W'(INT8_MAX) - 1;
      end else begin
        value <= ACT_OUT_W'(scaled);
      end
    end
  end

endmodule
