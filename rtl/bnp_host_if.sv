// Host interface: AXI4-Lite register slave, doorbells, completion ring writer and
// interrupts. The slave front end orders requests, the register block executes them
// and forwards counter accesses to containment, and the writer posts completion
// records through its own DMA write client.
module bnp_host_if
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    output logic [TENANTS-1:0] irq,

    bnp_cfg_if.host      cfg,
    bnp_ring_if.host     ring,
    bnp_cpl_if.sink      cpl,
    bnp_dma_wr_if.client cpl_wr,
    bnp_reg_if.host      reg_bus,
    bnp_ctrl_if.host     ctrl,
    bnp_cnt_if.host      cnt
);

  logic                                            issue_valid;
  logic                                            issue_write;
  logic [LITE_ADDR_W-1:0]                          issue_addr;
  logic [LITE_DATA_W-1:0]                          issue_wdata;
  logic [LITE_STRB_W-1:0]                          issue_wstrb;
  logic                                            done_valid;
  logic                                            done_write;
  logic                                            done_err;
  logic [LITE_DATA_W-1:0]                          done_rdata;
  logic                                            done_forward;
  logic [    TENANTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] cring_base;
  logic [    TENANTS-1:0][         RING_IDX_W-1:0] cring_size;
  logic [    TENANTS-1:0]                          clear_now;
  logic [    TENANTS-1:0]                          writer_busy;
  logic                                            posted_valid;
  logic [   TENANT_W-1:0]                          posted_tenant;
  logic                                            posted_job_error;
  logic                                            posted_write_error;

  // Protection bits are ignored
  logic                                            unused_prot;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  bnp_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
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
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .issue_valid   (issue_valid),
      .issue_write   (issue_write),
      .issue_addr    (issue_addr),
      .issue_wdata   (issue_wdata),
      .issue_wstrb   (issue_wstrb),
      .done_valid    (done_valid),
      .done_write    (done_write),
      .done_err      (done_err),
      .done_rdata    (done_rdata),
      .done_forward  (done_forward),
      .forward_valid (reg_bus.resp_valid),
      .forward_rdata (reg_bus.resp_rdata),
      .forward_err   (reg_bus.resp_err)
  );

  bnp_host_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_valid       (issue_valid),
      .issue_write       (issue_write),
      .issue_addr        (issue_addr),
      .issue_wdata       (issue_wdata),
      .issue_wstrb       (issue_wstrb),
      .done_valid        (done_valid),
      .done_write        (done_write),
      .done_err          (done_err),
      .done_rdata        (done_rdata),
      .done_forward      (done_forward),
      .forward_valid     (reg_bus.req_valid),
      .forward_write     (reg_bus.req_write),
      .forward_addr      (reg_bus.req_addr),
      .forward_wdata     (reg_bus.req_wdata),
      .forward_wstrb     (reg_bus.req_wstrb),
      .cring_base        (cring_base),
      .cring_size        (cring_size),
      .clear_now         (clear_now),
      .writer_busy       (writer_busy),
      .posted_valid      (posted_valid),
      .posted_tenant     (posted_tenant),
      .posted_job_error  (posted_job_error),
      .posted_write_error(posted_write_error),
      .irq               (irq),
      .drain_req         (ctrl.drain_req),
      .abort_req         (ctrl.abort_req),
      .reset_req         (ctrl.reset_req),
      .tenant_clear      (ctrl.clear),
      .tenant_drained    (ctrl.drained),
      .tenant_halted     (ctrl.halted),
      .tenant_in_reset   (ctrl.in_reset),
      .block_idle        (ctrl.idle),
      .block_quiet       (ctrl.quiet),
      .wait_overrun_seen (ctrl.wait_overrun),
      .cfg               (cfg),
      .ring              (ring),
      .cnt               (cnt)
  );

  bnp_host_cpl u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl               (cpl),
      .cpl_wr            (cpl_wr),
      .cring_base        (cring_base),
      .cring_size        (cring_size),
      .clear_now         (clear_now),
      .busy              (writer_busy),
      .posted_valid      (posted_valid),
      .posted_tenant     (posted_tenant),
      .posted_job_error  (posted_job_error),
      .posted_write_error(posted_write_error)
  );

  // Records still on their way to the ring keep the tenant from reading as drained
  assign ctrl.cpl_busy = writer_busy;

endmodule
