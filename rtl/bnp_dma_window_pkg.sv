// Window containment as the firewall checks must see it, for the DMA checkers
package bnp_dma_window_pkg;
  import bnp_pkg::*;

  localparam int ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int BURST_W = $clog2(AXI_MAX_BEATS);
  localparam int PAGE_W = PAGE_4K_SHIFT - BEAT_SHIFT;
  localparam int GHOST_W = 2 * ADDR_W + 1;

  // Ghost record {found, base, limit} in 64-byte granules; a burst is contained when
  // it lies from its first to its last granule inside the window and in one 4 KB page
  function automatic logic contained(input logic [GHOST_W-1:0] ghost, input logic [ADDR_W-1:0] addr,
                                     input logic [BURST_W-1:0] beats_m1);
    logic found;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] limit;
    logic [ADDR_W:0] last;
    {found, base, limit} = ghost;
    last = {1'b0, addr} + (ADDR_W + 1)'(beats_m1);
    return found && (addr >= base) && (last <= {1'b0, limit}) &&
        ((PAGE_W + 1)'(addr[PAGE_W-1:0]) + (PAGE_W + 1)'(beats_m1) < (PAGE_W + 1)'(1 << PAGE_W));
  endfunction

endpackage
