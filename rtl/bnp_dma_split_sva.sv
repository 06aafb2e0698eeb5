// Bound checks of the DMA firewall for one client: each burst is checked in its page
// against the tenant's windows of the cycle before, and every queued burst it
// admitted keeps the bounds of the window that admitted it for the checks further down
module bnp_dma_split_sva
  import bnp_pkg::*;
#(
    parameter  bit WRITE   = 1'b0,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int ADDR_W  = AXI_ADDR_W - BEAT_SHIFT,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int PAGE_W  = PAGE_4K_SHIFT - BEAT_SHIFT,
    localparam int GHOST_W = 2 * ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,

    input window_t [TENANTS-1:0][WINDOWS-1:0] window,

    input logic                   check_valid,
    input logic    [  ADDR_W-1:0] check_addr,
    input logic    [ BURST_W-1:0] check_beats_m1,
    input logic    [TENANT_W-1:0] check_tenant,
    input window_t [ WINDOWS-1:0] check_window,
    input logic    [  PAGE_W-1:0] check_end_low,
    input logic                   allowed,
    input logic                   served,

    input logic               burst_valid,
    input logic [ ADDR_W-1:0] burst_addr,
    input logic [BURST_W-1:0] burst_beats_m1,
    input logic               burst_denied,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr,

    output logic [GHOST_W-1:0] head_ghost
);

  logic [GHOST_W-1:0] ghost[DEPTH];
  logic [GHOST_W-1:0] admitted;
  logic [ADDR_W:0] check_last;
  logic found;
  window_t [TENANTS-1:0][WINDOWS-1:0] window_q;

  always_ff @(posedge clk) begin
    window_q <= window;
  end

  // First window of the tenant that holds the whole burst and allows its direction
  assign check_last = {1'b0, check_addr} + (ADDR_W + 1)'(check_beats_m1);

  always_comb begin
    found = 1'b0;
    admitted = '0;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if ((WRITE ? check_window[w].wr_en : check_window[w].rd_en) &&
          (check_addr >= check_window[w].base) && (check_last <= {1'b0, check_window[w].limit})) begin
        found = 1'b1;
        admitted = {1'b1, check_window[w].base, check_window[w].limit};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      ghost[write_ptr] <= admitted;
    end
  end

  assign head_ghost = ghost[read_ptr];

  // Check stage
  a_served :
  assert property (@(posedge clk) disable iff (!rst_n) served == check_valid);
  a_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid |-> check_window == window_q[check_tenant]);
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid |-> (PAGE_W + 1)'(check_addr[PAGE_W-1:0]) + (PAGE_W + 1)'(check_beats_m1) <
        (PAGE_W + 1)'(1 << PAGE_W));
  a_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid |-> check_end_low == check_addr[PAGE_W-1:0] + PAGE_W'(check_beats_m1));
  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> allowed == found);

  // Head burst
  a_head_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid && !burst_denied |-> bnp_dma_window_pkg::contained(
      head_ghost, burst_addr, burst_beats_m1
  ));

endmodule

// Bound in bnp_dma, one per client, because the window copy and the verdict come
// from the shared firewall
`define BNP_DMA_SPLIT_SVA(CLIENT, FIREWALL, INDEX, DIRECTION) \
  bind bnp_dma bnp_dma_split_sva #( \
      .WRITE(DIRECTION) \
  ) u_``CLIENT``_window_sva ( \
      .clk           (clk), \
      .rst_n         (rst_n), \
      .window        (cfg.window), \
      .check_valid   (u_``CLIENT``.u_split.check_valid), \
      .check_addr    (u_``CLIENT``.u_split.check.addr), \
      .check_beats_m1(u_``CLIENT``.u_split.check.beats_m1), \
      .check_tenant  (u_``CLIENT``.u_split.check.tenant), \
      .check_window  (FIREWALL.check_window), \
      .check_end_low (u_``CLIENT``.u_split.check_end_low), \
      .allowed       (FIREWALL.allowed), \
      .served        (FIREWALL.check_client[INDEX]), \
      .burst_valid   (u_``CLIENT``.u_split.burst_valid), \
      .burst_addr    (u_``CLIENT``.u_split.burst_addr), \
      .burst_beats_m1(u_``CLIENT``.u_split.burst_beats_m1), \
      .burst_denied  (u_``CLIENT``.u_split.burst_denied), \
      .write_ptr     (u_``CLIENT``.u_split.u_bursts.write_ptr), \
      .read_ptr      (u_``CLIENT``.u_split.u_bursts.read_ptr), \
      .head_ghost    () \
  );

`BNP_DMA_SPLIT_SVA(desc, u_read_firewall, 0, 1'b0)
`BNP_DMA_SPLIT_SVA(weight, u_read_firewall, 1, 1'b0)
`BNP_DMA_SPLIT_SVA(bias, u_read_firewall, 2, 1'b0)
`BNP_DMA_SPLIT_SVA(operand, u_read_firewall, 3, 1'b0)
`BNP_DMA_SPLIT_SVA(state_rd, u_read_firewall, 4, 1'b0)
`BNP_DMA_SPLIT_SVA(state_wr, u_write_firewall, 0, 1'b1)
`BNP_DMA_SPLIT_SVA(cpl, u_write_firewall, 1, 1'b1)

`undef BNP_DMA_SPLIT_SVA
