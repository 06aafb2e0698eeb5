// Window check shared by the splitters of the read clients or of the write clients.
// Each cycle one client whose cut burst has room in its queue is picked, the first
// client if it offers while first_enable is set and the others in turn, and the
// tenant's four windows are copied for it. The cycle after, the burst held in that
// client's check stage is compared with the copy, and the verdict goes back to the
// client with it.
module bnp_dma_firewall
  import bnp_pkg::*;
#(
    parameter  int CLIENTS = RD_CLIENTS,
    parameter  bit WRITE   = 1'b0,
    parameter  int FIRST   = -1,
    localparam int PAGE_W  = PAGE_4K_SHIFT - BEAT_SHIFT
) (
    input logic clk,
    input logic rst_n,

    input window_t [TENANTS-1:0][WINDOWS-1:0] window,
    input logic                               first_enable,

    // cut bursts waiting for the check stage
    input  logic [CLIENTS-1:0]               offer,
    input  logic [CLIENTS-1:0][TENANT_W-1:0] offer_tenant,
    output logic [CLIENTS-1:0]               grant,

    // bursts in the check stage of each client
    input  logic [CLIENTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] check_addr,
    input  logic [CLIENTS-1:0][             PAGE_W-1:0] check_end_low,
    output logic                                        allowed
);

  // pick one client per cycle
  logic [CLIENTS-1:0] first;
  logic [CLIENTS-1:0] rotate_grant;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      first[c] = (c == FIRST) && first_enable;
    end
  end

  bnp_dma_rr #(
      .N(CLIENTS)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(offer & ~first),
      .enable ((offer & first) == '0),
      .grant  (rotate_grant)
  );

  assign grant = ((offer & first) != '0) ? first : rotate_grant;

  logic [TENANT_W-1:0] grant_tenant;

  always_comb begin
    grant_tenant = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        grant_tenant = grant_tenant | offer_tenant[c];
      end
    end
  end

  // window copy of the picked tenant
  logic    [CLIENTS-1:0] check_client;
  window_t [WINDOWS-1:0] check_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_client <= '0;
    end else begin
      check_client <= grant;
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      check_window <= window[grant_tenant];
    end
  end

  // burst under check
  logic [AXI_ADDR_W-1:BEAT_SHIFT] addr;
  logic [             PAGE_W-1:0] end_low;
  logic [AXI_ADDR_W-1:BEAT_SHIFT] last;

  always_comb begin
    addr    = '0;
    end_low = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (check_client[c]) begin
        addr    = addr | check_addr[c];
        end_low = end_low | check_end_low[c];
      end
    end
  end

  // A burst never crosses its page, so its last granule shares the upper bits.
  assign last = {addr[AXI_ADDR_W-1:PAGE_4K_SHIFT], end_low};

  always_comb begin
    allowed = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if ((WRITE ? check_window[w].wr_en : check_window[w].rd_en) &&
          addr >= check_window[w].base && last <= check_window[w].limit) begin
        allowed = 1'b1;
      end
    end
  end

endmodule
