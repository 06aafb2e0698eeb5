// Formal top: bnp_dma with free clients, windows and AXI slave, after one reset of both
// domains. Windows may change in any cycle, as a register write can take effect in any.
`define DMA_WINDOW_SPLIT(NAME, DIRECTION, PATH, FIREWALL) \
  dma_window_split #( \
      .WRITE(DIRECTION) \
  ) u_``NAME ( \
      .clk           (clk), \
      .live          (live), \
      .window        (window), \
      .check_valid   (PATH.check_valid), \
      .check_addr    (PATH.check.addr), \
      .check_beats_m1(PATH.check.beats_m1), \
      .check_tenant  (PATH.check.tenant), \
      .check_window  (FIREWALL.check_window), \
      .check_end_low (PATH.check_end_low), \
      .allowed       (PATH.allowed), \
      .write_ptr     (PATH.u_bursts.write_ptr), \
      .read_ptr      (PATH.u_bursts.read_ptr), \
      .count         (PATH.u_bursts.count), \
      .slot_addr     ({PATH.u_bursts.slots[3][BURST_T_W-1-:ADDR_W], \
                       PATH.u_bursts.slots[2][BURST_T_W-1-:ADDR_W], \
                       PATH.u_bursts.slots[1][BURST_T_W-1-:ADDR_W], \
                       PATH.u_bursts.slots[0][BURST_T_W-1-:ADDR_W]}), \
      .slot_beats_m1({PATH.u_bursts.slots[3][BURST_T_W-1-ADDR_W-:BURST_W], \
                       PATH.u_bursts.slots[2][BURST_T_W-1-ADDR_W-:BURST_W], \
                       PATH.u_bursts.slots[1][BURST_T_W-1-ADDR_W-:BURST_W], \
                       PATH.u_bursts.slots[0][BURST_T_W-1-ADDR_W-:BURST_W]}), \
      .slot_denied   ({PATH.u_bursts.slots[3][0], PATH.u_bursts.slots[2][0], \
                       PATH.u_bursts.slots[1][0], PATH.u_bursts.slots[0][0]}), \
      .head_ghost    (NAME``_ghost) \
  );

`define DMA_WINDOW_READY(NAME, PATH) \
  logic [7:0][ADDR_W-1:0] NAME``_ready_addr; \
  logic [7:0][BURST_W-1:0] NAME``_ready_beats_m1; \
  logic [7:0] NAME``_ready_denied; \
  for (genvar i = 0; i < 8; i++) begin : g_``NAME``_ready \
    assign NAME``_ready_addr[i] = PATH.u_ready.slots[i][BURST_T_W-1-:ADDR_W]; \
    assign NAME``_ready_beats_m1[i] = PATH.u_ready.slots[i][BURST_T_W-1-ADDR_W-:BURST_W]; \
    assign NAME``_ready_denied[i] = PATH.u_ready.slots[i][0]; \
  end \
  dma_window_fifo #( \
      .DEPTH(8) \
  ) u_``NAME``_ready ( \
      .clk          (clk), \
      .live         (live), \
      .push         (PATH.filling_pop), \
      .push_ghost   (NAME``_ghost), \
      .write_ptr    (PATH.u_ready.write_ptr), \
      .read_ptr     (PATH.u_ready.read_ptr), \
      .count        (PATH.u_ready.count), \
      .slot_addr    (NAME``_ready_addr), \
      .slot_beats_m1(NAME``_ready_beats_m1), \
      .slot_denied  (NAME``_ready_denied), \
      .head_ghost   (NAME``_ready_ghost) \
  );

module dma_window_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,

    input window_t [TENANTS-1:0][WINDOWS-1:0] window,
    input logic [TENANTS-1:0] tenant_flush,

    input logic     [RD_CLIENTS-1:0] rd_req_valid,
    input dma_req_t [RD_CLIENTS-1:0] rd_req,
    input logic     [WR_CLIENTS-1:0] wr_req_valid,
    input dma_req_t [WR_CLIENTS-1:0] wr_req,
    input logic     [WR_CLIENTS-1:0] wr_data_valid,
    input logic     [WR_CLIENTS-1:0] wr_data_last
);

  localparam int ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int BURST_W = $clog2(AXI_MAX_BEATS);
  localparam int PAGE_W = PAGE_4K_SHIFT - BEAT_SHIFT;
  localparam int GHOST_W = 2 * ADDR_W + 1;
  localparam int BURST_T_W = ADDR_W + BURST_W + TENANT_W + SLOT_W + 3;

  // One reset of both domains in the first cycle, free resets after it
  logic started = 1'b0;
  logic live = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    live <= started;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n && !axi_rst_n);
    end
  end

  // Unit under proof
  logic                  m_axi_awvalid;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ AXI_LEN_W-1:0] m_axi_awlen;
  logic                  m_axi_arvalid;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [ AXI_LEN_W-1:0] m_axi_arlen;

  bnp_cfg_if cfg ();
  bnp_dmactl_if dmactl ();
  bnp_cnt_if cnt ();
  bnp_dma_rd_if rd[RD_CLIENTS] ();
  bnp_dma_wr_if wr[WR_CLIENTS] ();

  assign cfg.enable = '0;
  assign cfg.weight = '0;
  assign cfg.rweight = '0;
  assign cfg.quantum = '0;
  assign cfg.window = window;
  assign cfg.bucket = '0;
  assign dmactl.take_valid = 1'b0;
  assign dmactl.take_tenant = '0;
  assign dmactl.take_bytes = '0;
  assign dmactl.tenant_flush = tenant_flush;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    assign rd[c].req_valid = rd_req_valid[c];
    assign rd[c].req = rd_req[c];
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
    assign wr[c].req_valid = wr_req_valid[c];
    assign wr[c].req = wr_req[c];
    assign wr[c].data_valid = wr_data_valid[c];
    assign wr[c].data = '0;
    assign wr[c].strb = '0;
    assign wr[c].data_last = wr_data_last[c];
  end

  bnp_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_rst_n    (axi_rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_wvalid (),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .cfg          (cfg),
      .dmactl       (dmactl),
      .cnt          (cnt),
      .desc_rd      (rd[CL_DESC]),
      .wgt_rd       (rd[CL_WEIGHT]),
      .bias_rd      (rd[CL_BIAS]),
      .op_rd        (rd[CL_OPERAND]),
      .st_rd        (rd[CL_STATE_RD]),
      .st_wr        (wr[0]),
      .cpl_wr       (wr[1])
  );

  // Firewall of every client
  logic [GHOST_W-1:0] desc_ghost;
  logic [GHOST_W-1:0] weight_ghost;
  logic [GHOST_W-1:0] bias_ghost;
  logic [GHOST_W-1:0] operand_ghost;
  logic [GHOST_W-1:0] state_rd_ghost;
  logic [GHOST_W-1:0] state_wr_ghost;
  logic [GHOST_W-1:0] cpl_ghost;

  `DMA_WINDOW_SPLIT(desc, 1'b0, u_dma.u_desc.u_split, u_dma.u_read_firewall)
  `DMA_WINDOW_SPLIT(weight, 1'b0, u_dma.u_weight.u_split, u_dma.u_read_firewall)
  `DMA_WINDOW_SPLIT(bias, 1'b0, u_dma.u_bias.u_split, u_dma.u_read_firewall)
  `DMA_WINDOW_SPLIT(operand, 1'b0, u_dma.u_operand.u_split, u_dma.u_read_firewall)
  `DMA_WINDOW_SPLIT(state_rd, 1'b0, u_dma.u_state_rd.u_split, u_dma.u_read_firewall)
  `DMA_WINDOW_SPLIT(state_wr, 1'b1, u_dma.u_state_wr.u_split, u_dma.u_write_firewall)
  `DMA_WINDOW_SPLIT(cpl, 1'b1, u_dma.u_cpl.u_split, u_dma.u_write_firewall)

  // Write bursts with their data in
  logic [GHOST_W-1:0] state_wr_ready_ghost;
  logic [GHOST_W-1:0] cpl_ready_ghost;

  `DMA_WINDOW_READY(state_wr, u_dma.u_state_wr)
  `DMA_WINDOW_READY(cpl, u_dma.u_cpl)

  dma_window_check u_check (
      .clk           (clk),
      .live          (live),
      .axi_rst_n     (axi_rst_n),
      .rd_grant      (u_dma.rd_grant),
      .rd_ghost      ({state_rd_ghost, operand_ghost, bias_ghost, weight_ghost, desc_ghost}),
      .state_wr_ghost(state_wr_ready_ghost),
      .cpl_ghost     (cpl_ready_ghost),
      .ar_load       (u_dma.ar_load && rst_n),
      .aw_load       (u_dma.aw_load && rst_n),
      .aw_client     (u_dma.aw_client),
      .arvalid       (m_axi_arvalid),
      .araddr        (m_axi_araddr),
      .arlen         (m_axi_arlen),
      .awvalid       (m_axi_awvalid),
      .awaddr        (m_axi_awaddr),
      .awlen         (m_axi_awlen)
  );

endmodule
