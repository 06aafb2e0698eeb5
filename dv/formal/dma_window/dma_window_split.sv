// Firewall check stage of one DMA client and the bursts it queues
module dma_window_split
  import bnp_pkg::*;
#(
    parameter bit WRITE = 1'b0,
    parameter int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int ADDR_W = AXI_ADDR_W - BEAT_SHIFT,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int PAGE_W = PAGE_4K_SHIFT - BEAT_SHIFT,
    localparam int GHOST_W = 2 * ADDR_W + 1
) (
    input logic clk,
    input logic live,

    input window_t [TENANTS-1:0][WINDOWS-1:0] window,

    // check stage
    input logic                              check_valid,
    input logic    [ ADDR_W-1:0]             check_addr,
    input logic    [BURST_W-1:0]             check_beats_m1,
    input logic    [TENANT_W-1:0]            check_tenant,
    input window_t [WINDOWS-1:0]             check_window,
    input logic    [ PAGE_W-1:0]             check_end_low,
    input logic                              allowed,

    // burst queue
    input logic [  PTR_W-1:0]                write_ptr,
    input logic [  PTR_W-1:0]                read_ptr,
    input logic [    PTR_W:0]                count,
    input logic [DEPTH-1:0][ ADDR_W-1:0]     slot_addr,
    input logic [DEPTH-1:0][BURST_W-1:0]     slot_beats_m1,
    input logic [DEPTH-1:0]                  slot_denied,

    output logic [GHOST_W-1:0] head_ghost
);

  window_t [TENANTS-1:0][WINDOWS-1:0] window_q;
  logic [GHOST_W-1:0] admitted;
  logic [ADDR_W:0] check_last;
  logic found;

  always_ff @(posedge clk) begin
    window_q <= window;
  end

  // The first window of the tenant that holds the whole burst and allows its direction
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

  always_comb begin
    if (live && check_valid) begin
      // the windows checked are the tenant's windows of the cycle before
      a_snapshot : assert (check_window == window_q[check_tenant]);
      // the burst stays in its page and the check sees its true last granule
      a_page : assert ((PAGE_W + 1)'(check_addr[PAGE_W-1:0]) + (PAGE_W + 1)'(check_beats_m1) <
          (PAGE_W + 1)'(1 << PAGE_W));
      a_end : assert (check_end_low == check_addr[PAGE_W-1:0] + PAGE_W'(check_beats_m1));
      // the verdict is the containment rule
      a_verdict : assert (allowed == found);
    end
    if (live) begin
      a_room : assert (32'(count) + 32'(check_valid) <= DEPTH);
    end
  end

  dma_window_fifo #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk          (clk),
      .live         (live),
      .push         (check_valid),
      .push_ghost   (admitted),
      .write_ptr    (write_ptr),
      .read_ptr     (read_ptr),
      .count        (count),
      .slot_addr    (slot_addr),
      .slot_beats_m1(slot_beats_m1),
      .slot_denied  (slot_denied),
      .head_ghost   (head_ghost)
  );

endmodule
