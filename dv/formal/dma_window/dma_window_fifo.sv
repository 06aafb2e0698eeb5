// Window bounds that admitted each burst of one DMA FIFO, slot by slot
module dma_window_fifo
  import bnp_pkg::*;
#(
    parameter int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int ADDR_W = AXI_ADDR_W - BEAT_SHIFT,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int GHOST_W = 2 * ADDR_W + 1
) (
    input logic clk,
    input logic live,

    input logic               push,
    input logic [GHOST_W-1:0] push_ghost,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr,
    input logic [    PTR_W:0] count,

    input logic [DEPTH-1:0][ ADDR_W-1:0] slot_addr,
    input logic [DEPTH-1:0][BURST_W-1:0] slot_beats_m1,
    input logic [DEPTH-1:0]              slot_denied,

    output logic [GHOST_W-1:0] head_ghost
);

  logic [GHOST_W-1:0] ghost[DEPTH];

  always_ff @(posedge clk) begin
    if (push) begin
      ghost[write_ptr] <= push_ghost;
    end
  end

  assign head_ghost = ghost[read_ptr];

  // Occupancy
  always_comb begin
    if (live) begin
      a_count : assert (32'(count) <= DEPTH);
      a_pointers : assert (write_ptr == read_ptr + PTR_W'(count));
    end
  end

  // Every burst held and not denied lies contained the window that admitted it
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    logic held;
    logic contained;

    assign held = PTR_W'(PTR_W'(i) - read_ptr) < count;

    dma_window_inside u_inside (
        .ghost   (ghost[i]),
        .addr    (slot_addr[i]),
        .beats_m1(slot_beats_m1[i]),
        .contained  (contained)
    );

    always_comb begin
      if (live && held && !slot_denied[i]) begin
        a_slot : assert (contained);
      end
    end
  end

endmodule
