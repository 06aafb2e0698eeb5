// Token buckets of the tenants. The level counts 1/256 byte and refills by the rate
// every cycle up to 256 times the depth. Step takes from the scheduler and the bursts
// of the descriptor and completion clients are summed per tenant a cycle ahead and
// subtracted with the refill, so bucket_ok shows a take two cycles after it.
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
  localparam int TAKE_W = STEP_BYTES_W + BUCKET_FRAC;
  localparam int CHARGE_SHIFT = BEAT_SHIFT + BUCKET_FRAC;
  localparam int CHARGE_BEATS_W = BURST_W + 2;

  logic signed [LEVEL_W-1:0] level   [TENANTS];
  logic signed [LEVEL_W-1:0] headroom[TENANTS];
  logic signed [LEVEL_W-1:0] spend   [TENANTS];
  bucket_cfg_t [TENANTS-1:0] setting;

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
        headroom[t] <= LEVEL_W'({bucket[t].depth, BUCKET_FRAC'(0)}) - LEVEL_W'(bucket[t].rate);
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
        spend[t] <= LEVEL_W'(take) + (LEVEL_W'(beats) << CHARGE_SHIFT);
      end
    end
  end

  // refill up to the cap, then spend
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        level[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        logic signed [LEVEL_W-1:0] cap;
        cap = LEVEL_W'({setting[t].depth, BUCKET_FRAC'(0)});
        if (!setting[t].limit_en) begin
          level[t] <= cap;
        end else if (level[t] >= headroom[t]) begin
          level[t] <= cap - spend[t];
        end else begin
          level[t] <= level[t] + LEVEL_W'(setting[t].rate) - spend[t];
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
