// Bound checks of the DMA: AXI4 master rules, resets, limits, quiet period
module bnp_dma_sva
  import bnp_pkg::*;
  import bnp_dma_window_pkg::*;
#(
    localparam int READS_W  = $clog2(AXI_MAX_READS) + 1,
    localparam int WRITES_W = $clog2(AXI_MAX_WRITES) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  axi_rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  rready,
    input logic                  bready,
    input logic                  quiet,
    input logic                  ar_load,
    input logic                  aw_load,
    input logic [   READS_W-1:0] reads_open,
    input logic [  WRITES_W-1:0] writes_open,
    input logic [RD_CLIENTS-1:0] rd_offer,
    input logic [RD_CLIENTS-1:0] rd_grant,
    input logic [WR_CLIENTS-1:0] wr_grant,
    input logic                  ar_open,
    input logic [   READS_W-1:0] weight_open,
    input logic [   READS_W-1:0] weight_issued,
    input logic                  weight_flushing,
    input logic [   TENANTS-1:0] tenant_flush,
    input logic [  TENANT_W-1:0] ar_tenant,
    input logic [  TENANT_W-1:0] aw_tenant,

    // window bounds of the head bursts that may be granted
    input logic [RD_CLIENTS-1:0][GHOST_W-1:0] rd_ghost,
    input logic [WR_CLIENTS-1:0][GHOST_W-1:0] wr_ghost,
    input logic                               aw_client
);

  // The bus stage keeps an address through a block reset, and so do these
  logic [GHOST_W-1:0] ar_ghost;
  logic [GHOST_W-1:0] aw_ghost;

  always_ff @(posedge clk) begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rst_n && rd_grant[c]) begin
        ar_ghost <= rd_ghost[c];
      end
    end
    if (rst_n && aw_load) begin
      aw_ghost <= wr_ghost[aw_client];
    end
  end

  // every burst on the bus lies inside the window of its tenant that admitted it
  a_ar_window :
  assert property (@(posedge clk) disable iff (!axi_rst_n) arvalid |-> contained(
      ar_ghost, araddr[AXI_ADDR_W-1:BEAT_SHIFT], arlen[BURST_W-1:0]
  ));
  a_aw_window :
  assert property (@(posedge clk) disable iff (!axi_rst_n) awvalid |-> contained(
      aw_ghost, awaddr[AXI_ADDR_W-1:BEAT_SHIFT], awlen[BURST_W-1:0]
  ));

  // valid and payload held until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!axi_rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // WVALID stays up inside a burst
  a_w_gapless :
  assert property (@(posedge clk) disable iff (!axi_rst_n) wvalid && wready && !wlast |=> wvalid);

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid |-> arlen < AXI_LEN_W'(AXI_MAX_BEATS) && araddr[BEAT_SHIFT-1:0] == '0 &&
    7'(araddr[PAGE_4K_SHIFT-1:BEAT_SHIFT]) + 7'(arlen) < 7'(64));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid |-> awlen < AXI_LEN_W'(AXI_MAX_BEATS) && awaddr[BEAT_SHIFT-1:0] == '0 &&
    7'(awaddr[PAGE_4K_SHIFT-1:BEAT_SHIFT]) + 7'(awlen) < 7'(64));

  // responses taken exactly while both resets are released
  a_ready :
  assert property (@(posedge clk) rready == (rst_n && axi_rst_n) && bready == (rst_n && axi_rst_n));

  // nothing shown on the master while the memory side is in reset
  a_bus_reset :
  assert property (@(posedge clk) !axi_rst_n |-> !arvalid && !awvalid && !wvalid);

  // No new address while the block alone is in reset. An address loaded at the edge
  // that first samples rst_n low was taken before the reset and may show.
  a_block_reset_ar :
  assert property (@(posedge clk) !$past(rst_n) && !$past(arvalid) |-> !arvalid);
  a_block_reset_aw :
  assert property (@(posedge clk) !$past(rst_n) && !$past(awvalid) |-> !awvalid);

  // nothing new during reset or the quiet period
  a_quiet :
  assert property (@(posedge clk) (quiet || !rst_n) |-> !ar_load && !aw_load);

  // outstanding limits and one grant per channel
  a_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= READS_W'(AXI_MAX_READS));
  a_writes :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= WRITES_W'(AXI_MAX_WRITES));
  a_rd_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));
  a_wr_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));

  // Read arbitration. An open read goes to some offer, the weight stream goes first
  // below its share, and above it passes no waiting load. The arbiter's count of
  // weight bursts is the weight port's list of issued bursts, except while a
  // memory-side reset empties that list.
  logic [RD_CLIENTS-1:0] other_offer;
  logic                  weight_below;
  assign other_offer  = rd_offer & ~(RD_CLIENTS'(1) << CL_WEIGHT);
  assign weight_below = weight_open < READS_W'(WGT_FIRST_READS);

  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_open && rd_offer != '0 |-> rd_grant != '0);
  a_read_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & ~rd_offer) == '0);
  a_weight_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_open && rd_offer[CL_WEIGHT] && weight_below |-> rd_grant[CL_WEIGHT]);
  a_weight_share :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_grant[CL_WEIGHT] && other_offer != '0 |-> weight_below);
  a_weight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    !weight_flushing |-> weight_open == weight_issued);

  // no burst of a tenant in reset is issued
  a_flush_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> !tenant_flush[ar_tenant]);
  a_flush_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> !tenant_flush[aw_tenant]);

endmodule

bind bnp_dma bnp_dma_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .axi_rst_n(axi_rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .rready(m_axi_rready),
    .bready(m_axi_bready),
    .quiet(quiet),
    .ar_load(ar_load),
    .aw_load(aw_load),
    .reads_open(u_issue.reads_open),
    .writes_open(u_issue.writes_open),
    .rd_offer(rd_offer),
    .rd_grant(rd_grant),
    .wr_grant(wr_grant),
    .ar_open(u_issue.ar_open),
    .weight_open(u_issue.weight_open),
    .weight_issued(u_weight.u_issued.count),
    .weight_flushing(u_weight.flushing),
    .tenant_flush(dmactl.tenant_flush),
    .ar_tenant(u_issue.ar_tenant),
    .aw_tenant(aw_tenant),
    .rd_ghost({
      u_state_rd_window_sva.head_ghost,
      u_operand_window_sva.head_ghost,
      u_bias_window_sva.head_ghost,
      u_weight_window_sva.head_ghost,
      u_desc_window_sva.head_ghost
    }),
    .wr_ghost({u_cpl_sva.head_ghost, u_state_wr_sva.head_ghost}),
    .aw_client(aw_client)
);
