// DMA engine and memory firewall: the AXI4 master shared by the seven clients.
// Each client has its own splitter and ID, so its beats and responses come back in
// order without a reorder buffer. The read clients share one window check and the
// write clients another. Read addresses go out at one burst per cycle, the weight
// stream first until it holds its share of reads, and write bursts go out once
// buffered whole.
// Token buckets, outstanding-request counts and the post-reset quiet period live here.
// A memory-side reset alone makes every client answer what it holds as bus errors,
// and so does a tenant reset for the requests of that tenant not yet issued.
module bnp_dma
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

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

    bnp_cfg_if.user   cfg,
    bnp_dmactl_if.dma dmactl,
    bnp_cnt_if.dma    cnt,
    bnp_dma_rd_if.dma desc_rd,
    bnp_dma_rd_if.dma wgt_rd,
    bnp_dma_rd_if.dma bias_rd,
    bnp_dma_rd_if.dma op_rd,
    bnp_dma_rd_if.dma st_rd,
    bnp_dma_wr_if.dma st_wr,
    bnp_dma_wr_if.dma cpl_wr
);

  localparam int BURST_W = $clog2(AXI_MAX_BEATS);
  localparam int PORTS = RD_CLIENTS + WR_CLIENTS;
  localparam int QUIET_W = $clog2(QUIET_CYCLES);
  localparam int PAGE_W = PAGE_4K_SHIFT - BEAT_SHIFT;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // fixed request fields
  assign m_axi_arsize  = SIZE_BEAT;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot  = '0;
  assign m_axi_awsize  = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot  = '0;

  // Responses are taken whenever both resets are released, and dropped in the
  // quiet period because they belong to bursts from before the reset.
  logic bus_up;

  assign bus_up = rst_n && axi_rst_n;
  assign m_axi_rready = bus_up;
  assign m_axi_bready = bus_up;

  // memory-side reset alone
  logic bus_was_down;
  logic flush_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_was_down <= 1'b1;
    end else begin
      bus_was_down <= !axi_rst_n;
    end
  end

  assign flush_start = rst_n && !axi_rst_n && !bus_was_down;

  // quiet period
  logic               quiet;
  logic [QUIET_W-1:0] quiet_count;
  logic               bus_idle;
  logic               bus_fresh;

  // A reset that took the bus stage down with the memory system leaves nothing
  // outstanding, so we skip the quiet period after it. Only a block reset alone
  // needs one.
  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      bus_fresh <= 1'b1;
    end else if (rst_n) begin
      bus_fresh <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet       <= 1'b1;
      quiet_count <= '0;
    end else if (quiet && bus_fresh) begin
      quiet <= 1'b0;
    end else if (quiet && bus_idle) begin
      quiet_count <= quiet_count + 1'b1;
      if (quiet_count == QUIET_W'(QUIET_CYCLES - 1)) begin
        quiet <= 1'b0;
      end
    end
  end

  assign dmactl.quiet = quiet;

  // client ports
  logic [RD_CLIENTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] rd_head_addr;
  logic [RD_CLIENTS-1:0][            BURST_W-1:0] rd_head_beats_m1;
  logic [RD_CLIENTS-1:0][           TENANT_W-1:0] rd_head_tenant;
  logic [RD_CLIENTS-1:0]                          rd_offer;
  logic [RD_CLIENTS-1:0]                          rd_grant;
  logic [RD_CLIENTS-1:0]                          r_hit;
  logic [RD_CLIENTS-1:0]                          r_done;
  logic                                           weight_below;
  logic [WR_CLIENTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] wr_head_addr;
  logic [WR_CLIENTS-1:0][            BURST_W-1:0] wr_head_beats_m1;
  logic [WR_CLIENTS-1:0][           TENANT_W-1:0] wr_head_tenant;
  logic [WR_CLIENTS-1:0]                          wr_ready_offer;
  logic [WR_CLIENTS-1:0]                          wr_ready_refuse;
  logic [WR_CLIENTS-1:0]                          wr_offer;
  logic [WR_CLIENTS-1:0]                          wr_grant;
  logic [WR_CLIENTS-1:0]                          drain_bank;
  logic [WR_CLIENTS-1:0]                          drain_turn;
  logic [WR_CLIENTS-1:0]                          buffer_read;
  logic [WR_CLIENTS-1:0][         AXI_DATA_W-1:0] buffer_data;
  logic [WR_CLIENTS-1:0][         AXI_STRB_W-1:0] buffer_strb;
  logic [WR_CLIENTS-1:0]                          b_hit;
  logic [     PORTS-1:0]                          refuse;
  logic [     PORTS-1:0]                          refuse_grant;
  logic [     PORTS-1:0]                          open_valid;
  logic [     PORTS-1:0][           TENANT_W-1:0] open_tenant;
  logic [     PORTS-1:0][             SLOT_W-1:0] open_slot;
  logic [     PORTS-1:0]                          open_slot_valid;
  logic [     PORTS-1:0]                          close_valid;
  logic [     PORTS-1:0][           TENANT_W-1:0] close_tenant;
  logic [     PORTS-1:0][             SLOT_W-1:0] close_slot;
  logic [     PORTS-1:0]                          close_slot_valid;
  logic [     PORTS-1:0]                          check_offer;
  logic [     PORTS-1:0][           TENANT_W-1:0] check_tenant;
  logic [     PORTS-1:0]                          check_grant;
  logic [     PORTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] check_addr;
  logic [     PORTS-1:0][             PAGE_W-1:0] check_end_low;
  logic                                           read_allowed;
  logic                                           write_allowed;

  // read data, shared by the beat registers of the read clients
  logic [AXI_DATA_W-1:0]                          read_data;
  logic                                           r_accept;
  logic                                           r_error;
  logic                                           b_error;

  assign r_error  = (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);
  assign b_error  = (m_axi_bresp == RESP_SLVERR) || (m_axi_bresp == RESP_DECERR);

  assign r_accept = m_axi_rvalid && bus_up && !quiet;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      r_hit[c] = r_accept && (m_axi_rid == AXI_ID_W'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      read_data <= m_axi_rdata;
    end
  end

  always_comb begin
    for (int w = 0; w < WR_CLIENTS; w++) begin
      b_hit[w] = m_axi_bvalid && bus_up && !quiet && (m_axi_bid == AXI_ID_W'(CL_STATE_WR + w));
    end
  end

  // window checks, one for the read clients and one for the write clients
  bnp_dma_firewall #(
      .CLIENTS(RD_CLIENTS),
      .WRITE  (1'b0),
      .FIRST  (int'(CL_WEIGHT))
  ) u_read_firewall (
      .clk          (clk),
      .rst_n        (rst_n),
      .window       (cfg.window),
      .first_enable (weight_below),
      .offer        (check_offer[RD_CLIENTS-1:0]),
      .offer_tenant (check_tenant[RD_CLIENTS-1:0]),
      .grant        (check_grant[RD_CLIENTS-1:0]),
      .check_addr   (check_addr[RD_CLIENTS-1:0]),
      .check_end_low(check_end_low[RD_CLIENTS-1:0]),
      .allowed      (read_allowed)
  );

  bnp_dma_firewall #(
      .CLIENTS(WR_CLIENTS),
      .WRITE  (1'b1)
  ) u_write_firewall (
      .clk          (clk),
      .rst_n        (rst_n),
      .window       (cfg.window),
      .first_enable (1'b0),
      .offer        (check_offer[PORTS-1:RD_CLIENTS]),
      .offer_tenant (check_tenant[PORTS-1:RD_CLIENTS]),
      .grant        (check_grant[PORTS-1:RD_CLIENTS]),
      .check_addr   (check_addr[PORTS-1:RD_CLIENTS]),
      .check_end_low(check_end_low[PORTS-1:RD_CLIENTS]),
      .allowed      (write_allowed)
  );

  bnp_dma_rdport #(
      .INFLIGHT(AXI_MAX_READS)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (desc_rd),
      .check_offer     (check_offer[CL_DESC]),
      .check_tenant    (check_tenant[CL_DESC]),
      .check_grant     (check_grant[CL_DESC]),
      .check_addr      (check_addr[CL_DESC]),
      .check_end_low   (check_end_low[CL_DESC]),
      .allowed         (read_allowed),
      .read_data       (read_data),
      .head_addr       (rd_head_addr[CL_DESC]),
      .head_beats_m1   (rd_head_beats_m1[CL_DESC]),
      .head_tenant     (rd_head_tenant[CL_DESC]),
      .offer           (rd_offer[CL_DESC]),
      .grant           (rd_grant[CL_DESC]),
      .refuse          (refuse[CL_DESC]),
      .refuse_grant    (refuse_grant[CL_DESC]),
      .r_hit           (r_hit[CL_DESC]),
      .r_last          (m_axi_rlast),
      .r_error         (r_error),
      .r_done          (r_done[CL_DESC]),
      .open_valid      (open_valid[CL_DESC]),
      .open_tenant     (open_tenant[CL_DESC]),
      .open_slot       (open_slot[CL_DESC]),
      .open_slot_valid (open_slot_valid[CL_DESC]),
      .close_valid     (close_valid[CL_DESC]),
      .close_tenant    (close_tenant[CL_DESC]),
      .close_slot      (close_slot[CL_DESC]),
      .close_slot_valid(close_slot_valid[CL_DESC])
  );

  bnp_dma_rdport #(
      .INFLIGHT(AXI_MAX_READS)
  ) u_weight (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (wgt_rd),
      .check_offer     (check_offer[CL_WEIGHT]),
      .check_tenant    (check_tenant[CL_WEIGHT]),
      .check_grant     (check_grant[CL_WEIGHT]),
      .check_addr      (check_addr[CL_WEIGHT]),
      .check_end_low   (check_end_low[CL_WEIGHT]),
      .allowed         (read_allowed),
      .read_data       (read_data),
      .head_addr       (rd_head_addr[CL_WEIGHT]),
      .head_beats_m1   (rd_head_beats_m1[CL_WEIGHT]),
      .head_tenant     (rd_head_tenant[CL_WEIGHT]),
      .offer           (rd_offer[CL_WEIGHT]),
      .grant           (rd_grant[CL_WEIGHT]),
      .refuse          (refuse[CL_WEIGHT]),
      .refuse_grant    (refuse_grant[CL_WEIGHT]),
      .r_hit           (r_hit[CL_WEIGHT]),
      .r_last          (m_axi_rlast),
      .r_error         (r_error),
      .r_done          (r_done[CL_WEIGHT]),
      .open_valid      (open_valid[CL_WEIGHT]),
      .open_tenant     (open_tenant[CL_WEIGHT]),
      .open_slot       (open_slot[CL_WEIGHT]),
      .open_slot_valid (open_slot_valid[CL_WEIGHT]),
      .close_valid     (close_valid[CL_WEIGHT]),
      .close_tenant    (close_tenant[CL_WEIGHT]),
      .close_slot      (close_slot[CL_WEIGHT]),
      .close_slot_valid(close_slot_valid[CL_WEIGHT])
  );

  bnp_dma_rdport #(
      .INFLIGHT(AXI_MAX_READS)
  ) u_bias (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (bias_rd),
      .check_offer     (check_offer[CL_BIAS]),
      .check_tenant    (check_tenant[CL_BIAS]),
      .check_grant     (check_grant[CL_BIAS]),
      .check_addr      (check_addr[CL_BIAS]),
      .check_end_low   (check_end_low[CL_BIAS]),
      .allowed         (read_allowed),
      .read_data       (read_data),
      .head_addr       (rd_head_addr[CL_BIAS]),
      .head_beats_m1   (rd_head_beats_m1[CL_BIAS]),
      .head_tenant     (rd_head_tenant[CL_BIAS]),
      .offer           (rd_offer[CL_BIAS]),
      .grant           (rd_grant[CL_BIAS]),
      .refuse          (refuse[CL_BIAS]),
      .refuse_grant    (refuse_grant[CL_BIAS]),
      .r_hit           (r_hit[CL_BIAS]),
      .r_last          (m_axi_rlast),
      .r_error         (r_error),
      .r_done          (r_done[CL_BIAS]),
      .open_valid      (open_valid[CL_BIAS]),
      .open_tenant     (open_tenant[CL_BIAS]),
      .open_slot       (open_slot[CL_BIAS]),
      .open_slot_valid (open_slot_valid[CL_BIAS]),
      .close_valid     (close_valid[CL_BIAS]),
      .close_tenant    (close_tenant[CL_BIAS]),
      .close_slot      (close_slot[CL_BIAS]),
      .close_slot_valid(close_slot_valid[CL_BIAS])
  );

  bnp_dma_rdport #(
      .INFLIGHT(AXI_MAX_READS)
  ) u_operand (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (op_rd),
      .check_offer     (check_offer[CL_OPERAND]),
      .check_tenant    (check_tenant[CL_OPERAND]),
      .check_grant     (check_grant[CL_OPERAND]),
      .check_addr      (check_addr[CL_OPERAND]),
      .check_end_low   (check_end_low[CL_OPERAND]),
      .allowed         (read_allowed),
      .read_data       (read_data),
      .head_addr       (rd_head_addr[CL_OPERAND]),
      .head_beats_m1   (rd_head_beats_m1[CL_OPERAND]),
      .head_tenant     (rd_head_tenant[CL_OPERAND]),
      .offer           (rd_offer[CL_OPERAND]),
      .grant           (rd_grant[CL_OPERAND]),
      .refuse          (refuse[CL_OPERAND]),
      .refuse_grant    (refuse_grant[CL_OPERAND]),
      .r_hit           (r_hit[CL_OPERAND]),
      .r_last          (m_axi_rlast),
      .r_error         (r_error),
      .r_done          (r_done[CL_OPERAND]),
      .open_valid      (open_valid[CL_OPERAND]),
      .open_tenant     (open_tenant[CL_OPERAND]),
      .open_slot       (open_slot[CL_OPERAND]),
      .open_slot_valid (open_slot_valid[CL_OPERAND]),
      .close_valid     (close_valid[CL_OPERAND]),
      .close_tenant    (close_tenant[CL_OPERAND]),
      .close_slot      (close_slot[CL_OPERAND]),
      .close_slot_valid(close_slot_valid[CL_OPERAND])
  );

  bnp_dma_rdport #(
      .INFLIGHT(AXI_MAX_READS)
  ) u_state_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (st_rd),
      .check_offer     (check_offer[CL_STATE_RD]),
      .check_tenant    (check_tenant[CL_STATE_RD]),
      .check_grant     (check_grant[CL_STATE_RD]),
      .check_addr      (check_addr[CL_STATE_RD]),
      .check_end_low   (check_end_low[CL_STATE_RD]),
      .allowed         (read_allowed),
      .read_data       (read_data),
      .head_addr       (rd_head_addr[CL_STATE_RD]),
      .head_beats_m1   (rd_head_beats_m1[CL_STATE_RD]),
      .head_tenant     (rd_head_tenant[CL_STATE_RD]),
      .offer           (rd_offer[CL_STATE_RD]),
      .grant           (rd_grant[CL_STATE_RD]),
      .refuse          (refuse[CL_STATE_RD]),
      .refuse_grant    (refuse_grant[CL_STATE_RD]),
      .r_hit           (r_hit[CL_STATE_RD]),
      .r_last          (m_axi_rlast),
      .r_error         (r_error),
      .r_done          (r_done[CL_STATE_RD]),
      .open_valid      (open_valid[CL_STATE_RD]),
      .open_tenant     (open_tenant[CL_STATE_RD]),
      .open_slot       (open_slot[CL_STATE_RD]),
      .open_slot_valid (open_slot_valid[CL_STATE_RD]),
      .close_valid     (close_valid[CL_STATE_RD]),
      .close_tenant    (close_tenant[CL_STATE_RD]),
      .close_slot      (close_slot[CL_STATE_RD]),
      .close_slot_valid(close_slot_valid[CL_STATE_RD])
  );

  bnp_dma_wrport u_state_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (st_wr),
      .check_offer     (check_offer[RD_CLIENTS+0]),
      .check_tenant    (check_tenant[RD_CLIENTS+0]),
      .check_grant     (check_grant[RD_CLIENTS+0]),
      .check_addr      (check_addr[RD_CLIENTS+0]),
      .check_end_low   (check_end_low[RD_CLIENTS+0]),
      .allowed         (write_allowed),
      .head_addr       (wr_head_addr[0]),
      .head_beats_m1   (wr_head_beats_m1[0]),
      .head_tenant     (wr_head_tenant[0]),
      .offer           (wr_ready_offer[0]),
      .grant           (wr_grant[0]),
      .refuse          (wr_ready_refuse[0]),
      .refuse_grant    (refuse_grant[RD_CLIENTS+0]),
      .drain_bank      (drain_bank[0]),
      .drain_turn      (drain_turn[0]),
      .read_en         (buffer_read[0]),
      .read_data       (buffer_data[0]),
      .read_strb       (buffer_strb[0]),
      .b_hit           (b_hit[0]),
      .b_error         (b_error),
      .close_valid     (close_valid[RD_CLIENTS+0]),
      .close_tenant    (close_tenant[RD_CLIENTS+0]),
      .close_slot      (close_slot[RD_CLIENTS+0]),
      .close_slot_valid(close_slot_valid[RD_CLIENTS+0])
  );

  bnp_dma_wrport u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_start     (flush_start),
      .tenant_flush    (dmactl.tenant_flush),
      .port            (cpl_wr),
      .check_offer     (check_offer[RD_CLIENTS+1]),
      .check_tenant    (check_tenant[RD_CLIENTS+1]),
      .check_grant     (check_grant[RD_CLIENTS+1]),
      .check_addr      (check_addr[RD_CLIENTS+1]),
      .check_end_low   (check_end_low[RD_CLIENTS+1]),
      .allowed         (write_allowed),
      .head_addr       (wr_head_addr[1]),
      .head_beats_m1   (wr_head_beats_m1[1]),
      .head_tenant     (wr_head_tenant[1]),
      .offer           (wr_ready_offer[1]),
      .grant           (wr_grant[1]),
      .refuse          (wr_ready_refuse[1]),
      .refuse_grant    (refuse_grant[RD_CLIENTS+1]),
      .drain_bank      (drain_bank[1]),
      .drain_turn      (drain_turn[1]),
      .read_en         (buffer_read[1]),
      .read_data       (buffer_data[1]),
      .read_strb       (buffer_strb[1]),
      .b_hit           (b_hit[1]),
      .b_error         (b_error),
      .close_valid     (close_valid[RD_CLIENTS+1]),
      .close_tenant    (close_tenant[RD_CLIENTS+1]),
      .close_slot      (close_slot[RD_CLIENTS+1]),
      .close_slot_valid(close_slot_valid[RD_CLIENTS+1])
  );

  // Write requests are counted here and not in the write ports, and a write head is
  // held back here while its tenant is cut off or a memory-side reset starts. Each
  // path from a write port input to one of its outputs would otherwise cross the
  // port's block within the cycle.
  assign open_valid[RD_CLIENTS+0]      = st_wr.req_valid && st_wr.req_ready;
  assign open_tenant[RD_CLIENTS+0]     = st_wr.req.tenant;
  assign open_slot[RD_CLIENTS+0]       = st_wr.req.slot;
  assign open_slot_valid[RD_CLIENTS+0] = st_wr.req.slot_valid;
  assign open_valid[RD_CLIENTS+1]      = cpl_wr.req_valid && cpl_wr.req_ready;
  assign open_tenant[RD_CLIENTS+1]     = cpl_wr.req.tenant;
  assign open_slot[RD_CLIENTS+1]       = cpl_wr.req.slot;
  assign open_slot_valid[RD_CLIENTS+1] = cpl_wr.req.slot_valid;

  for (genvar w = 0; w < WR_CLIENTS; w++) begin : g_wr_head
    assign wr_offer[w] = wr_ready_offer[w] && !dmactl.tenant_flush[wr_head_tenant[w]];
    assign refuse[RD_CLIENTS+w] = wr_ready_refuse[w] && !flush_start &&
        !dmactl.tenant_flush[wr_head_tenant[w]];
  end

  // address and denial arbitration
  logic                           ar_free;
  logic                           ar_load;
  logic [           AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:BEAT_SHIFT] ar_addr;
  logic [            BURST_W-1:0] ar_beats_m1;
  logic                           aw_free;
  logic                           aw_accept;
  logic                           aw_load;
  logic                           aw_client;
  logic [AXI_ADDR_W-1:BEAT_SHIFT] aw_addr;
  logic [            BURST_W-1:0] aw_beats_m1;
  logic [           TENANT_W-1:0] aw_tenant;

  bnp_dma_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .bus_up          (bus_up),
      .quiet           (quiet),
      .rd_offer        (rd_offer),
      .rd_head_addr    (rd_head_addr),
      .rd_head_beats_m1(rd_head_beats_m1),
      .rd_head_tenant  (rd_head_tenant),
      .rd_grant        (rd_grant),
      .r_done          (r_done),
      .weight_below    (weight_below),
      .wr_offer        (wr_offer),
      .wr_head_addr    (wr_head_addr),
      .wr_head_beats_m1(wr_head_beats_m1),
      .wr_head_tenant  (wr_head_tenant),
      .wr_grant        (wr_grant),
      .b_done          (|b_hit),
      .refuse          (refuse),
      .refuse_grant    (refuse_grant),
      .ar_free         (ar_free),
      .ar_load         (ar_load),
      .ar_id           (ar_id),
      .ar_addr         (ar_addr),
      .ar_beats_m1     (ar_beats_m1),
      .aw_free         (aw_free),
      .aw_load         (aw_load),
      .aw_client       (aw_client),
      .aw_addr         (aw_addr),
      .aw_beats_m1     (aw_beats_m1),
      .aw_tenant       (aw_tenant),
      .cnt             (cnt)
  );

  // write data
  logic                  feed_valid;
  logic [AXI_DATA_W-1:0] feed_data;
  logic [AXI_STRB_W-1:0] feed_strb;
  logic                  feed_ready;

  // An address accepted in the quiet period is left over from before the reset,
  // and the bus stage sends its beats without us.
  bnp_dma_wfeed u_wfeed (
      .clk        (clk),
      .rst_n      (bus_up),
      .aw_accept  (aw_accept && !quiet),
      .aw_client  (m_axi_awid == AXI_ID_W'(CL_CPL)),
      .aw_beats_m1(m_axi_awlen[BURST_W-1:0]),
      .drain_bank (drain_bank),
      .drain_turn (drain_turn),
      .read_en    (buffer_read),
      .read_data  (buffer_data),
      .read_strb  (buffer_strb),
      .feed_valid (feed_valid),
      .feed_data  (feed_data),
      .feed_strb  (feed_strb),
      .feed_ready (feed_ready)
  );

  // bus stage
  bnp_dma_bus u_bus (
      .clk          (clk),
      .axi_rst_n    (axi_rst_n),
      .rst_n        (rst_n),
      .ar_load      (ar_load),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_beats_m1  (ar_beats_m1),
      .ar_free      (ar_free),
      .aw_load      (aw_load),
      .aw_id        (aw_client ? AXI_ID_W'(CL_CPL) : AXI_ID_W'(CL_STATE_WR)),
      .aw_addr      (aw_addr),
      .aw_beats_m1  (aw_beats_m1),
      .aw_free      (aw_free),
      .aw_accept    (aw_accept),
      .feed_valid   (feed_valid),
      .feed_data    (feed_data),
      .feed_strb    (feed_strb),
      .feed_ready   (feed_ready),
      .idle         (bus_idle),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast)
  );

  // token buckets
  logic [1:0]               charge_valid;
  logic [1:0][TENANT_W-1:0] charge_tenant;
  logic [1:0][ BURST_W-1:0] charge_beats_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_valid <= '0;
    end else begin
      charge_valid <= {aw_load && aw_client, rd_grant[CL_DESC]};
    end
  end

  always_ff @(posedge clk) begin
    charge_tenant   <= {aw_tenant, rd_head_tenant[CL_DESC]};
    charge_beats_m1 <= {aw_beats_m1, rd_head_beats_m1[CL_DESC]};
  end

  bnp_dma_bucket u_bucket (
      .clk            (clk),
      .rst_n          (rst_n),
      .bucket         (cfg.bucket),
      .take_valid     (dmactl.take_valid),
      .take_tenant    (dmactl.take_tenant),
      .take_bytes     (dmactl.take_bytes),
      .charge_valid   (charge_valid),
      .charge_tenant  (charge_tenant),
      .charge_beats_m1(charge_beats_m1),
      .bucket_ok      (dmactl.bucket_ok)
  );

  // outstanding requests
  bnp_dma_busy #(
      .PORTS(PORTS)
  ) u_busy (
      .clk             (clk),
      .rst_n           (rst_n),
      .open_valid      (open_valid),
      .open_tenant     (open_tenant),
      .open_slot       (open_slot),
      .open_slot_valid (open_slot_valid),
      .close_valid     (close_valid),
      .close_tenant    (close_tenant),
      .close_slot      (close_slot),
      .close_slot_valid(close_slot_valid),
      .tenant_busy     (dmactl.tenant_busy),
      .slot_busy       (dmactl.slot_busy)
  );

endmodule
