// Wait-bound monitor: cycles each candidate tenant has waited for a dispatch
module bnp_sched_wait
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  TENANTS-1:0] candidate,
    input logic [  TENANTS-1:0] tenant_work,
    input logic                 dispatch,
    input logic [ TENANT_W-1:0] dispatch_tenant,
    input logic [QUANTUM_W-1:0] quantum,

    output logic overrun
);

  localparam int COUNT_W = $clog2(TENANTS + 1);
  localparam int WAIT_W = QUANTUM_W + COUNT_W + 1;

  logic [COUNT_W-1:0] work_count;
  logic [WAIT_W-1:0] limit;
  logic [TENANTS-1:0][WAIT_W-1:0] waited;
  logic [TENANTS-1:0] reported;
  logic [TENANTS-1:0] over;

  // A candidate has work itself, so n + 1 is the number of tenants with work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_count <= '0;
      limit <= '0;
    end else begin
      work_count <= COUNT_W'($countones(tenant_work));
      limit <= WAIT_W'(quantum) * WAIT_W'(work_count);
    end
  end

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      over[t] = waited[t] > limit;
    end
  end

  // Wait counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited   <= '0;
      reported <= '0;
      overrun  <= 1'b0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (!candidate[t] || (dispatch && (dispatch_tenant == TENANT_W'(t)))) begin
          waited[t]   <= '0;
          reported[t] <= 1'b0;
        end else begin
          if (!(&waited[t])) begin
            waited[t] <= waited[t] + 1'b1;
          end
          if (over[t]) begin
            reported[t] <= 1'b1;
          end
        end
      end
      overrun <= |(over & ~reported & candidate);
    end
  end

endmodule
