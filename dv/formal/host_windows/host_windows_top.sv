// Proof harness of the host interface window registers, every input free after the
// first block reset. The AXI-Lite inputs need no protocol constraint, because the model
// takes each transfer as the slave accepts it. Containment inputs are free, so tenant
// resets start and end at any time.
module host_windows_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
    input logic                   s_axil_wvalid,
    input logic [LITE_DATA_W-1:0] s_axil_wdata,
    input logic [LITE_STRB_W-1:0] s_axil_wstrb,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_rready,

    // Containment
    input logic [TENANTS-1:0] tenant_clear,
    input logic [TENANTS-1:0] tenant_drained,
    input logic [TENANTS-1:0] tenant_halted,
    input logic [TENANTS-1:0] tenant_in_reset,
    input logic               block_idle,
    input logic               block_quiet,
    input logic               wait_overrun,

    input logic                   counter_valid,
    input logic [LITE_DATA_W-1:0] counter_rdata,
    input logic                   counter_err,

    // Fetcher, scheduler and DMA
    input logic                take_valid,
    input logic [TENANT_W-1:0] take_tenant,
    input logic                advance_valid,
    input logic [TENANT_W-1:0] advance_tenant,

    input logic                    cpl_valid,
    input logic     [TENANT_W-1:0] cpl_tenant,
    input cpl_rec_t                cpl_rec,

    input logic     cpl_req_ready,
    input logic     cpl_data_ready,
    input logic     cpl_resp_valid,
    input dma_err_e cpl_resp_err
);

  // The first cycle is a block reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Unit under proof
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic                   s_axil_bvalid;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [LITE_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic [    TENANTS-1:0] irq;

  bnp_cfg_if cfg ();
  bnp_ring_if ring ();
  bnp_cpl_if cpl ();
  bnp_dma_wr_if cpl_wr ();
  bnp_reg_if reg_bus ();
  bnp_ctrl_if ctrl ();
  bnp_cnt_if cnt ();

  assign ctrl.clear = tenant_clear;
  assign ctrl.drained = tenant_drained;
  assign ctrl.halted = tenant_halted;
  assign ctrl.in_reset = tenant_in_reset;
  assign ctrl.idle = block_idle;
  assign ctrl.quiet = block_quiet;
  assign ctrl.wait_overrun = wait_overrun;

  assign reg_bus.resp_valid = counter_valid;
  assign reg_bus.resp_rdata = counter_rdata;
  assign reg_bus.resp_err = counter_err;

  assign ring.take_valid = take_valid;
  assign ring.take_tenant = take_tenant;
  assign ring.advance_valid = advance_valid;
  assign ring.advance_tenant = advance_tenant;

  assign cpl.valid = cpl_valid;
  assign cpl.tenant = cpl_tenant;
  assign cpl.rec = cpl_rec;

  assign cpl_wr.req_ready = cpl_req_ready;
  assign cpl_wr.data_ready = cpl_data_ready;
  assign cpl_wr.resp_valid = cpl_resp_valid;
  assign cpl_wr.resp_err = cpl_resp_err;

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
      .cfg           (cfg),
      .ring          (ring),
      .cpl           (cpl),
      .cpl_wr        (cpl_wr),
      .reg_bus       (reg_bus),
      .ctrl          (ctrl),
      .cnt           (cnt)
  );

  host_windows_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (started),
      .awvalid     (s_axil_awvalid),
      .awready     (s_axil_awready),
      .awaddr      (s_axil_awaddr),
      .wvalid      (s_axil_wvalid),
      .wready      (s_axil_wready),
      .wdata       (s_axil_wdata),
      .wstrb       (s_axil_wstrb),
      .hand_on     (u_host_if.u_axil.aw_pop),
      .window      (cfg.window),
      .done_valid  (u_host_if.u_regs.done_valid),
      .done_write  (u_host_if.u_regs.done_write),
      .done_err    (u_host_if.u_regs.done_err),
      .aw_count    (u_host_if.u_axil.u_aw_fifo.count),
      .aw_read_ptr (u_host_if.u_axil.u_aw_fifo.read_ptr),
      .aw_write_ptr(u_host_if.u_axil.u_aw_fifo.write_ptr),
      .aw_entries  ({u_host_if.u_axil.u_aw_fifo.entries[1], u_host_if.u_axil.u_aw_fifo.entries[0]}),
      .w_count     (u_host_if.u_axil.u_w_fifo.count),
      .w_read_ptr  (u_host_if.u_axil.u_w_fifo.read_ptr),
      .w_write_ptr (u_host_if.u_axil.u_w_fifo.write_ptr),
      .w_entries   ({u_host_if.u_axil.u_w_fifo.entries[1], u_host_if.u_axil.u_w_fifo.entries[0]}),
      .issue_valid (u_host_if.u_axil.issue_valid),
      .issue_write (u_host_if.u_axil.issue_write),
      .issue_addr  (u_host_if.u_axil.issue_addr),
      .issue_wdata (u_host_if.u_axil.issue_wdata),
      .issue_wstrb (u_host_if.u_axil.issue_wstrb),
      .exec_valid  (u_host_if.u_regs.exec_valid),
      .exec_write  (u_host_if.u_regs.exec_write),
      .exec_addr   (u_host_if.u_regs.exec_addr),
      .exec_wdata  (u_host_if.u_regs.exec_wdata),
      .exec_wstrb  (u_host_if.u_regs.exec_wstrb)
  );

endmodule
