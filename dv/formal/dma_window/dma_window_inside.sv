// A burst lies inside its recorded window, in one 4 KB page, in 64-byte granules
module dma_window_inside
  import bnp_dma_window_pkg::*;
(
    input  logic [GHOST_W-1:0] ghost,
    input  logic [ ADDR_W-1:0] addr,
    input  logic [BURST_W-1:0] beats_m1,
    output logic               contained
);

  assign contained = bnp_dma_window_pkg::contained(ghost, addr, beats_m1);

endmodule
