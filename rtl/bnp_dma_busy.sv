// Outstanding client requests per tenant and per job slot. Opens and closes are
// registered and summed per counter, and a registered open already shows as busy,
// so busy rises the cycle after a request is accepted.
module bnp_dma_busy
  import bnp_pkg::*;
#(
    parameter int PORTS = RD_CLIENTS + WR_CLIENTS
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]               open_valid,
    input logic [PORTS-1:0][TENANT_W-1:0] open_tenant,
    input logic [PORTS-1:0][  SLOT_W-1:0] open_slot,
    input logic [PORTS-1:0]               open_slot_valid,
    input logic [PORTS-1:0]               close_valid,
    input logic [PORTS-1:0][TENANT_W-1:0] close_tenant,
    input logic [PORTS-1:0][  SLOT_W-1:0] close_slot,
    input logic [PORTS-1:0]               close_slot_valid,

    output logic [  TENANTS-1:0] tenant_busy,
    output logic [JOB_SLOTS-1:0] slot_busy
);

  // Every port holds well under a hundred requests, so ten bits never wrap.
  localparam int COUNT_W = 10;
  localparam int STEP_W = $clog2(PORTS + 1);

  // registered events
  logic [PORTS-1:0]               opened;
  logic [PORTS-1:0][TENANT_W-1:0] opened_tenant;
  logic [PORTS-1:0][ JSLOT_W-1:0] opened_slot;
  logic [PORTS-1:0]               opened_slot_valid;
  logic [PORTS-1:0]               closed;
  logic [PORTS-1:0][TENANT_W-1:0] closed_tenant;
  logic [PORTS-1:0][ JSLOT_W-1:0] closed_slot;
  logic [PORTS-1:0]               closed_slot_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= '0;
      closed <= '0;
    end else begin
      opened <= open_valid;
      closed <= close_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      opened_tenant[p]     <= open_tenant[p];
      opened_slot[p]       <= job_slot(open_tenant[p], open_slot[p]);
      opened_slot_valid[p] <= open_slot_valid[p];
      closed_tenant[p]     <= close_tenant[p];
      closed_slot[p]       <= job_slot(close_tenant[p], close_slot[p]);
      closed_slot_valid[p] <= close_slot_valid[p];
    end
  end

  // counters
  logic [  TENANTS-1:0][COUNT_W-1:0] tenant_count;
  logic [JOB_SLOTS-1:0][COUNT_W-1:0] slot_count;
  logic [  TENANTS-1:0]              tenant_opening;
  logic [JOB_SLOTS-1:0]              slot_opening;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenant_count <= '0;
      slot_count   <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        logic [STEP_W-1:0] up;
        logic [STEP_W-1:0] down;
        up   = '0;
        down = '0;
        for (int p = 0; p < PORTS; p++) begin
          up   = up + STEP_W'(opened[p] && opened_tenant[p] == TENANT_W'(t));
          down = down + STEP_W'(closed[p] && closed_tenant[p] == TENANT_W'(t));
        end
        tenant_count[t] <= tenant_count[t] + COUNT_W'(up) - COUNT_W'(down);
      end
      for (int js = 0; js < JOB_SLOTS; js++) begin
        logic [STEP_W-1:0] up;
        logic [STEP_W-1:0] down;
        up   = '0;
        down = '0;
        for (int p = 0; p < PORTS; p++) begin
          up = up + STEP_W'(opened[p] && opened_slot_valid[p] && opened_slot[p] == JSLOT_W'(js));
          down = down +
              STEP_W'(closed[p] && closed_slot_valid[p] && closed_slot[p] == JSLOT_W'(js));
        end
        slot_count[js] <= slot_count[js] + COUNT_W'(up) - COUNT_W'(down);
      end
    end
  end

  always_comb begin
    tenant_opening = '0;
    slot_opening   = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (opened[p]) begin
        tenant_opening[opened_tenant[p]] = 1'b1;
        if (opened_slot_valid[p]) begin
          slot_opening[opened_slot[p]] = 1'b1;
        end
      end
    end
    for (int t = 0; t < TENANTS; t++) begin
      tenant_busy[t] = (tenant_count[t] != '0) || tenant_opening[t];
    end
    for (int js = 0; js < JOB_SLOTS; js++) begin
      slot_busy[js] = (slot_count[js] != '0) || slot_opening[js];
    end
  end

endmodule
