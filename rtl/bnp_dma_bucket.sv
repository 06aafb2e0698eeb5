// Token buckets of the tenants. The level counts 1/256 byte and refills by the rate
// every cycle up to 256 times the depth. Step takes from the scheduler and the bursts
// of the descriptor and completion clients are summed per tenant a cycle ahead and
// subtracted with the refill, so bucket_ok shows a take two cycles after it. Every
// 48-bit sum is built from 24-bit halves to fit the cycle.
module bnp_dma_bucket
  import bnp_pkg::*;
#(
    localparam int BURST_W = $clog2(AXI_MAX_BEATS)
) (
    input logic clk,
    input logic rst_n,

    input bucket_cfg_t [TENANTS-1:0] bucket,

    input logic                    take_valid,
    input logic [    TENANT_W-1:0] take_tenant,
    input logic [STEP_BYTES_W-1:0] take_bytes,

    // bursts charged at issue
    input logic [1:0]               charge_valid,
    input logic [1:0][TENANT_W-1:0] charge_tenant,
    input logic [1:0][ BURST_W-1:0] charge_beats_m1,

    output logic [TENANTS-1:0] bucket_ok
);

  // 2^40 is the deepest bucket and the largest take, so 48 bits leave a wide margin
  // below zero for charges that are never held back.
  localparam int LEVEL_W = 48;
  localparam int HALF_W = LEVEL_W / 2;
  localparam int TAKE_W = STEP_BYTES_W + BUCKET_FRAC;
  localparam int CHARGE_SHIFT = BEAT_SHIFT + BUCKET_FRAC;
  localparam int CHARGE_BEATS_W = BURST_W + 2;

  typedef logic [LEVEL_W-1:0] level_t;

  logic signed [LEVEL_W-1:0] level   [TENANTS];
  logic signed [LEVEL_W-1:0] headroom[TENANTS];
  logic signed [LEVEL_W-1:0] spend   [TENANTS];
  bucket_cfg_t [TENANTS-1:0] setting;

  // Wide sums are split in halves, and the upper half is added for both carries and
  // picked by the lower half's carry, so no carry runs across all 48 bits.
  function automatic level_t split_add(input level_t a, input level_t b, input logic carry_in);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high_plain;
    logic [HALF_W-1:0] high_carry;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]} + (HALF_W + 1)'(carry_in);
    high_plain = a[LEVEL_W-1:HALF_W] + b[LEVEL_W-1:HALF_W];
    high_carry = a[LEVEL_W-1:HALF_W] + b[LEVEL_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carry : high_plain, low[HALF_W-1:0]};
  endfunction

  // Three operands reduced to two by one row of full adders
  function automatic level_t three_add(input level_t a, input level_t b, input level_t c,
                                       input logic carry_in);
    level_t sum;
    level_t carry;
    sum = a ^ b ^ c;
    carry = {
      (a[LEVEL_W-2:0] & b[LEVEL_W-2:0]) | (a[LEVEL_W-2:0] & c[LEVEL_W-2:0]) |
             (b[LEVEL_W-2:0] & c[LEVEL_W-2:0]),
      1'b0
    };
    return split_add(sum, carry, carry_in);
  endfunction

  // a >= b for signed levels, from the compared halves
  function automatic logic level_at_least(input level_t a, input level_t b);
    logic high_greater;
    logic high_equal;
    high_greater = $signed(a[LEVEL_W-1:HALF_W]) > $signed(b[LEVEL_W-1:HALF_W]);
    high_equal   = a[LEVEL_W-1:HALF_W] == b[LEVEL_W-1:HALF_W];
    return high_greater || (high_equal && (a[HALF_W-1:0] >= b[HALF_W-1:0]));
  endfunction

  // settings, one cycle behind the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setting <= '0;
      for (int t = 0; t < TENANTS; t++) begin
        headroom[t] <= '0;
      end
    end else begin
      setting <= bucket;
      for (int t = 0; t < TENANTS; t++) begin
        headroom[t] <= split_add(LEVEL_W'({bucket[t].depth, BUCKET_FRAC'(0)}),
                                 ~LEVEL_W'(bucket[t].rate), 1'b1);
      end
    end
  end

  // what each tenant spends this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        spend[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        logic [CHARGE_BEATS_W-1:0] beats;
        logic [        TAKE_W-1:0] take;
        beats = '0;
        for (int source = 0; source < 2; source++) begin
          if (charge_valid[source] && charge_tenant[source] == TENANT_W'(t)) begin
            beats = beats + CHARGE_BEATS_W'(charge_beats_m1[source]) + 1'b1;
          end
        end
        take = '0;
        if (take_valid && take_tenant == TENANT_W'(t)) begin
          take = {take_bytes, BUCKET_FRAC'(0)};
        end
        spend[t] <= split_add(LEVEL_W'(take), LEVEL_W'(beats) << CHARGE_SHIFT, 1'b0);
      end
    end
  end

  // refill up to the cap, then spend; the negated spend is ~spend + 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        level[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        level_t cap;
        cap = LEVEL_W'({setting[t].depth, BUCKET_FRAC'(0)});
        if (!setting[t].limit_en) begin
          level[t] <= cap;
        end else if (level_at_least(level[t], headroom[t])) begin
          level[t] <= split_add(cap, ~spend[t], 1'b1);
        end else begin
          level[t] <= three_add(level[t], LEVEL_W'(setting[t].rate), ~spend[t], 1'b1);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      bucket_ok[t] = !level[t][LEVEL_W-1];
    end
  end

endmodule
