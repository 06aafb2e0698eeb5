// Besra-NPU top level. The units meet only through their interfaces here, and each
// row engine (MAC array, activation unit and cell update) is one pass of the engine
// loop. The top adds no logic of its own.
module bnp_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    // AXI4-Lite register slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [LITE_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 memory master
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    output logic [TENANTS-1:0] irq
);

  // Control path
  bnp_cfg_if cfg ();
  bnp_ring_if ring ();
  bnp_job_if job ();
  bnp_cpl_if cpl ();
  bnp_desc_if desc ();
  bnp_dmactl_if dmactl ();
  bnp_ctrl_if ctrl ();
  bnp_cnt_if cnt ();
  bnp_reg_if counter_reg ();

  // DMA clients
  bnp_dma_rd_if desc_rd ();
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_dma_rd_if op_rd ();
  bnp_dma_rd_if st_rd ();
  bnp_dma_wr_if st_wr ();
  bnp_dma_wr_if cpl_wr ();

  // Step commands
  bnp_step_if step_opbuf ();
  bnp_step_if step_wdec ();
  bnp_step_if step_mac[ENGINES] ();
  bnp_step_if step_act[ENGINES] ();
  bnp_step_if step_cell[ENGINES] ();
  bnp_step_if step_state ();

  // Datapath, one of each per engine
  bnp_wgrp_if grp[ENGINES] ();
  bnp_opread_if opread[ENGINES] ();
  bnp_mwr_if mwr[ENGINES] ();
  bnp_cstate_if cstate[ENGINES] ();
  bnp_col_if col_bus[ENGINES] ();

  bnp_host_if u_host_if (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .cfg           (cfg.host),
      .ring          (ring.host),
      .cpl           (cpl.sink),
      .cpl_wr        (cpl_wr.client),
      .reg_bus       (counter_reg.host),
      .ctrl          (ctrl.host),
      .cnt           (cnt.host)
  );

  bnp_contain u_contain (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_bus   (counter_reg.target),
      .ctrl      (ctrl.contain),
      .cnt       (cnt.contain),
      .dma_status(dmactl.contain)
  );

  bnp_job_fetch u_job_fetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .ring   (ring.fetch),
      .cfg    (cfg.user),
      .ctrl   (ctrl.fetch),
      .desc_rd(desc_rd.client),
      .job    (job.fetch),
      .desc   (desc.owner)
  );

  bnp_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.sched),
      .desc      (desc.reader),
      .cfg       (cfg.user),
      .ctrl      (ctrl.sched),
      .dmactl    (dmactl.sched),
      .cnt       (cnt.sched),
      .cpl       (cpl.source),
      .step_opbuf(step_opbuf.sched),
      .step_wdec (step_wdec.sched),
      .step_mac  (step_mac),
      .step_act  (step_act),
      .step_cell (step_cell),
      .step_state(step_state.sched)
  );

  bnp_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_rst_n    (axi_rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .cfg          (cfg.user),
      .dmactl       (dmactl.dma),
      .cnt          (cnt.dma),
      .desc_rd      (desc_rd.dma),
      .wgt_rd       (wgt_rd.dma),
      .bias_rd      (bias_rd.dma),
      .op_rd        (op_rd.dma),
      .st_rd        (st_rd.dma),
      .st_wr        (st_wr.dma),
      .cpl_wr       (cpl_wr.dma)
  );

  bnp_wdec u_wdec (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step_wdec.unit),
      .wgt_rd (wgt_rd.client),
      .bias_rd(bias_rd.client),
      .grp    (grp)
  );

  bnp_opbuf u_opbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step_opbuf.unit),
      .op_rd(op_rd.client),
      .rd   (opread),
      .mwr  (mwr)
  );

  // Row engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    bnp_row_if row ();
    bnp_gate_if gate ();

    bnp_mac #(
        .ENGINE(e)
    ) u_mac (
        .clk  (clk),
        .rst_n(rst_n),
        .step (step_mac[e].unit),
        .grp  (grp[e].sink),
        .rd   (opread[e].array),
        .row  (row.source)
    );

    bnp_act #(
        .ENGINE(e)
    ) u_act (
        .clk  (clk),
        .rst_n(rst_n),
        .step (step_act[e].unit),
        .row  (row.sink),
        .gate (gate.source)
    );

    bnp_cell #(
        .ENGINE(e)
    ) u_cell (
        .clk   (clk),
        .rst_n (rst_n),
        .step  (step_cell[e].unit),
        .gate  (gate.sink),
        .cstate(cstate[e].sink),
        .col   (col_bus[e].source),
        .mwr   (mwr[e].source)
    );
  end

  bnp_state u_state (
      .clk   (clk),
      .rst_n (rst_n),
      .step  (step_state.unit),
      .st_rd (st_rd.client),
      .st_wr (st_wr.client),
      .cstate(cstate),
      .col   (col_bus)
  );

endmodule
