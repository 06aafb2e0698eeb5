// Address and denial arbitration of the DMA. Read addresses go out at one burst per
// cycle. The weight stream goes first until it has WGT_FIRST_READS bursts in flight, the
// other read clients then go in turn, and the weight stream takes the reads they leave.
// Write addresses alternate between the two write clients, and each channel keeps its
// outstanding count under the AXI limit. The burst and denial events for the counters
// leave here.
module bnp_dma_issue
  import bnp_pkg::*;
#(
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int PORTS   = RD_CLIENTS + WR_CLIENTS
) (
    input logic clk,
    input logic rst_n,
    input logic bus_up,
    input logic quiet,

    // read clients
    input  logic [RD_CLIENTS-1:0]                          rd_offer,
    input  logic [RD_CLIENTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] rd_head_addr,
    input  logic [RD_CLIENTS-1:0][            BURST_W-1:0] rd_head_beats_m1,
    input  logic [RD_CLIENTS-1:0][           TENANT_W-1:0] rd_head_tenant,
    output logic [RD_CLIENTS-1:0]                          rd_grant,
    input  logic [RD_CLIENTS-1:0]                          r_done,
    output logic                                           weight_below,

    // write clients
    input  logic [WR_CLIENTS-1:0]                          wr_offer,
    input  logic [WR_CLIENTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] wr_head_addr,
    input  logic [WR_CLIENTS-1:0][            BURST_W-1:0] wr_head_beats_m1,
    input  logic [WR_CLIENTS-1:0][           TENANT_W-1:0] wr_head_tenant,
    output logic [WR_CLIENTS-1:0]                          wr_grant,
    input  logic                                           b_done,

    // denied bursts
    input  logic [PORTS-1:0] refuse,
    output logic [PORTS-1:0] refuse_grant,

    // bus stage
    input  logic                           ar_free,
    output logic                           ar_load,
    output logic [           AXI_ID_W-1:0] ar_id,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] ar_addr,
    output logic [            BURST_W-1:0] ar_beats_m1,
    input  logic                           aw_free,
    output logic                           aw_load,
    output logic                           aw_client,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] aw_addr,
    output logic [            BURST_W-1:0] aw_beats_m1,
    output logic [           TENANT_W-1:0] aw_tenant,

    bnp_cnt_if.dma cnt
);

  localparam int READS_W = $clog2(AXI_MAX_READS) + 1;
  localparam int WRITES_W = $clog2(AXI_MAX_WRITES) + 1;

  // Read address arbitration. The decoder fetches weights far ahead, while a step
  // waits on its operand, state and bias loads, so once the weight stream holds
  // WGT_FIRST_READS bursts a waiting load goes before it.
  logic [   READS_W-1:0] reads_open;
  logic [   READS_W-1:0] weight_open;
  logic                  ar_open;
  logic [RD_CLIENTS-1:0] other_offer;
  logic                  weight_first;
  logic [RD_CLIENTS-1:0] rotate_grant;

  assign ar_open = bus_up && !quiet && ar_free && (reads_open < READS_W'(AXI_MAX_READS));
  assign other_offer = rd_offer & ~(RD_CLIENTS'(1) << CL_WEIGHT);
  assign weight_below = weight_open < READS_W'(WGT_FIRST_READS);
  assign weight_first = rd_offer[CL_WEIGHT] && (weight_below || (other_offer == '0));

  bnp_dma_rr #(
      .N(RD_CLIENTS)
  ) u_read_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(other_offer),
      .enable (ar_open && !weight_first),
      .grant  (rotate_grant)
  );

  always_comb begin
    rd_grant = rotate_grant;
    if (ar_open && weight_first) begin
      rd_grant = RD_CLIENTS'(1) << CL_WEIGHT;
    end
  end

  logic [TENANT_W-1:0] ar_tenant;

  always_comb begin
    ar_load     = |rd_grant;
    ar_id       = '0;
    ar_addr     = '0;
    ar_beats_m1 = '0;
    ar_tenant   = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (rd_grant[c]) begin
        ar_id       = ar_id | AXI_ID_W'(c);
        ar_addr     = ar_addr | rd_head_addr[c];
        ar_beats_m1 = ar_beats_m1 | rd_head_beats_m1[c];
        ar_tenant   = ar_tenant | rd_head_tenant[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bus_up) begin
      reads_open  <= '0;
      weight_open <= '0;
    end else begin
      reads_open  <= reads_open + READS_W'(ar_load) - READS_W'(|r_done);
      weight_open <= weight_open + READS_W'(rd_grant[CL_WEIGHT]) - READS_W'(r_done[CL_WEIGHT]);
    end
  end

  // write address arbitration
  logic [WRITES_W-1:0] writes_open;
  logic                aw_open;

  assign aw_open = bus_up && !quiet && aw_free && (writes_open < WRITES_W'(AXI_MAX_WRITES));

  bnp_dma_rr #(
      .N(WR_CLIENTS)
  ) u_write_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(wr_offer),
      .enable (aw_open),
      .grant  (wr_grant)
  );

  assign aw_load     = |wr_grant;
  assign aw_client   = wr_grant[1];
  assign aw_addr     = wr_head_addr[aw_client];
  assign aw_beats_m1 = wr_head_beats_m1[aw_client];
  assign aw_tenant   = wr_head_tenant[aw_client];

  always_ff @(posedge clk) begin
    if (!bus_up) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + WRITES_W'(aw_load) - WRITES_W'(b_done);
    end
  end

  // denied bursts of every client, one per cycle
  logic [TENANT_W-1:0] refuse_tenant;

  bnp_dma_rr #(
      .N(PORTS)
  ) u_refuse_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(refuse),
      .enable (rst_n && !quiet),
      .grant  (refuse_grant)
  );

  always_comb begin
    refuse_tenant = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (refuse_grant[c]) begin
        refuse_tenant = refuse_tenant | rd_head_tenant[c];
      end
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      if (refuse_grant[RD_CLIENTS+w]) begin
        refuse_tenant = refuse_tenant | wr_head_tenant[w];
      end
    end
  end

  // counter events
  logic                count_rd_valid;
  logic [TENANT_W-1:0] count_rd_tenant;
  logic [ AXI_LEN_W:0] count_rd_beats;
  logic                count_wr_valid;
  logic [TENANT_W-1:0] count_wr_tenant;
  logic [ AXI_LEN_W:0] count_wr_beats;
  logic                count_deny_valid;
  logic [TENANT_W-1:0] count_deny_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_rd_valid   <= 1'b0;
      count_wr_valid   <= 1'b0;
      count_deny_valid <= 1'b0;
    end else begin
      count_rd_valid   <= ar_load;
      count_wr_valid   <= aw_load;
      count_deny_valid <= |refuse_grant;
    end
  end

  always_ff @(posedge clk) begin
    count_rd_tenant   <= ar_tenant;
    count_rd_beats    <= (AXI_LEN_W + 1)'(ar_beats_m1) + 1'b1;
    count_wr_tenant   <= aw_tenant;
    count_wr_beats    <= (AXI_LEN_W + 1)'(aw_beats_m1) + 1'b1;
    count_deny_tenant <= refuse_tenant;
  end

  // A burst loaded at the last edge before a memory-side reset never shows on the bus,
  // so its count event is dropped with it.
  assign cnt.rd_valid    = count_rd_valid && bus_up;
  assign cnt.rd_tenant   = count_rd_tenant;
  assign cnt.rd_beats    = count_rd_beats;
  assign cnt.wr_valid    = count_wr_valid && bus_up;
  assign cnt.wr_tenant   = count_wr_tenant;
  assign cnt.wr_beats    = count_wr_beats;
  assign cnt.deny_valid  = count_deny_valid;
  assign cnt.deny_tenant = count_deny_tenant;

endmodule
