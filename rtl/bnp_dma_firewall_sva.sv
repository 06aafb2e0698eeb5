// Bound checks of the shared DMA firewall: one client checked per cycle, the first
// client ahead of the others while enabled, and offers held until granted
module bnp_dma_firewall_sva
  import bnp_pkg::*;
#(
    parameter int CLIENTS = RD_CLIENTS,
    parameter int FIRST   = -1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             first_enable,
    input logic [CLIENTS-1:0]               offer,
    input logic [CLIENTS-1:0][TENANT_W-1:0] offer_tenant,
    input logic [CLIENTS-1:0]               grant,
    input logic [CLIENTS-1:0]               check_client
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_one_grant :
  assert property ($onehot0(grant));
  a_offered :
  assert property ((grant & ~offer) == '0);
  a_busy :
  assert property (offer != '0 |-> grant != '0);

  // the verdict goes back to the client granted the cycle before, and to no other
  a_check_client :
  assert property ($past(rst_n) |-> check_client == $past(grant));

  if (FIRST >= 0 && FIRST < CLIENTS) begin : g_first
    a_first :
    assert property (offer[FIRST] && first_enable |-> grant == CLIENTS'(1) << FIRST);
  end

  // A client keeps its offer and tenant until granted, because the window copy is
  // taken for the tenant offered in the grant cycle.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_offer_hold :
    assert property (offer[c] && !grant[c] |=> offer[c] && $stable(offer_tenant[c]));
  end

endmodule

bind bnp_dma_firewall bnp_dma_firewall_sva #(
    .CLIENTS(CLIENTS),
    .FIRST  (FIRST)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_enable(first_enable),
    .offer       (offer),
    .offer_tenant(offer_tenant),
    .grant       (grant),
    .check_client(check_client)
);
