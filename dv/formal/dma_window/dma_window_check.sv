// Every burst on the AR and AW channels lies contained the window that admitted it
module dma_window_check
  import bnp_pkg::*;
#(
    localparam int ADDR_W  = AXI_ADDR_W - BEAT_SHIFT,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int GHOST_W = 2 * ADDR_W + 1
) (
    input logic clk,
    input logic live,
    input logic axi_rst_n,

    input logic [RD_CLIENTS-1:0]              rd_grant,
    input logic [RD_CLIENTS-1:0][GHOST_W-1:0] rd_ghost,
    input logic [   GHOST_W-1:0]              state_wr_ghost,
    input logic [   GHOST_W-1:0]              cpl_ghost,
    input logic                               ar_load,
    input logic                               aw_load,
    input logic                               aw_client,

    input logic                  arvalid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  awvalid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen
);

  logic [GHOST_W-1:0] ar_ghost;
  logic [GHOST_W-1:0] aw_ghost;
  logic [GHOST_W-1:0] granted;
  logic ar_contained;
  logic aw_contained;

  always_comb begin
    granted = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_grant[c]) begin
        granted = rd_ghost[c];
      end
    end
  end

  // The address registers of the bus stage keep their burst through a block reset
  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_ghost <= granted;
    end
    if (aw_load) begin
      aw_ghost <= aw_client ? cpl_ghost : state_wr_ghost;
    end
  end

  dma_window_inside u_ar (
      .ghost    (ar_ghost),
      .addr     (araddr[AXI_ADDR_W-1:BEAT_SHIFT]),
      .beats_m1 (arlen[BURST_W-1:0]),
      .contained(ar_contained)
  );

  dma_window_inside u_aw (
      .ghost    (aw_ghost),
      .addr     (awaddr[AXI_ADDR_W-1:BEAT_SHIFT]),
      .beats_m1 (awlen[BURST_W-1:0]),
      .contained(aw_contained)
  );

  always_comb begin
    if (live && arvalid) begin
      a_ar_window : assert (ar_contained);
      a_ar_shape : assert ((araddr[BEAT_SHIFT-1:0] == '0) && (32'(arlen) < AXI_MAX_BEATS));
    end
    if (live && awvalid) begin
      a_aw_window : assert (aw_contained);
      a_aw_shape : assert ((awaddr[BEAT_SHIFT-1:0] == '0) && (32'(awlen) < AXI_MAX_BEATS));
    end
  end

  // Not vacuous: a burst on each channel that a window of its direction admitted
  always_comb begin
    if (live) begin
      c_ar_burst : cover (arvalid && ar_ghost[GHOST_W-1]);
      c_aw_burst : cover (awvalid && aw_ghost[GHOST_W-1]);
    end
  end

endmodule
