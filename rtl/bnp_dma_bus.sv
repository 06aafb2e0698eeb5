// AXI4 request and write-data stage of the DMA, reset only with the memory system.
// It keeps an address it presents valid until accepted and owes the beats of every
// accepted write burst. After a block reset it sends those owed beats itself, with
// zero data and strobes, so the interconnect never sees a short burst.
module bnp_dma_bus
  import bnp_pkg::*;
#(
    localparam int BURST_W = $clog2(AXI_MAX_BEATS)
) (
    input logic clk,
    input logic axi_rst_n,
    input logic rst_n,

    // read address from the block
    input  logic                           ar_load,
    input  logic [           AXI_ID_W-1:0] ar_id,
    input  logic [AXI_ADDR_W-1:BEAT_SHIFT] ar_addr,
    input  logic [            BURST_W-1:0] ar_beats_m1,
    output logic                           ar_free,

    // write address from the block
    input  logic                           aw_load,
    input  logic [           AXI_ID_W-1:0] aw_id,
    input  logic [AXI_ADDR_W-1:BEAT_SHIFT] aw_addr,
    input  logic [            BURST_W-1:0] aw_beats_m1,
    output logic                           aw_free,
    output logic                           aw_accept,

    // write beats from the block
    input  logic                  feed_valid,
    input  logic [AXI_DATA_W-1:0] feed_data,
    input  logic [AXI_STRB_W-1:0] feed_strb,
    output logic                  feed_ready,

    output logic idle,

    // AXI4 master
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast
);

  logic ar_valid;
  logic aw_valid;
  logic w_valid;

  // The valids are masked with axi_rst_n so that none shows at the first edge of a
  // memory-side reset, before the registers have cleared.
  assign m_axi_arvalid = ar_valid && axi_rst_n;
  assign m_axi_awvalid = aw_valid && axi_rst_n;
  assign m_axi_wvalid = w_valid && axi_rst_n;

  // address registers
  assign ar_free = !ar_valid || m_axi_arready;
  assign aw_free = !aw_valid || m_axi_awready;
  assign aw_accept = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
    end else begin
      if (ar_load && rst_n) begin
        ar_valid <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid <= 1'b0;
      end
      if (aw_load && rst_n) begin
        aw_valid <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && rst_n) begin
      m_axi_arid   <= ar_id;
      m_axi_araddr <= {ar_addr, BEAT_SHIFT'(0)};
      m_axi_arlen  <= AXI_LEN_W'(ar_beats_m1);
    end
    if (aw_load && rst_n) begin
      m_axi_awid   <= aw_id;
      m_axi_awaddr <= {aw_addr, BEAT_SHIFT'(0)};
      m_axi_awlen  <= AXI_LEN_W'(aw_beats_m1);
    end
  end

  // lengths of accepted bursts whose beats are still owed
  logic [BURST_W-1:0] owed_head;
  logic               owed_empty;
  logic [BURST_W-1:0] beats_left;
  logic [BURST_W-1:0] beats_after;
  logic               in_burst;
  logic               orphan;
  logic               zero_fill;
  logic               w_free;
  logic               w_load;
  logic               beat_owed;

  bnp_dma_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(AXI_MAX_WRITES)
  ) u_owed (
      .clk      (clk),
      .rst_n    (axi_rst_n),
      .push     (aw_accept),
      .push_data(m_axi_awlen[BURST_W-1:0]),
      .pop      (w_load && !in_burst),
      .head     (owed_head),
      .empty    (owed_empty),
      .full     (),
      .count    ()
  );

  // Beats owed from before a block reset are sent as zero fill, because the block
  // has dropped their data.
  assign zero_fill = orphan || !rst_n;
  assign in_burst = (beats_left != '0);
  assign beat_owed = in_burst || !owed_empty;
  assign w_free = !w_valid || m_axi_wready;
  assign w_load = w_free && beat_owed && (zero_fill || feed_valid);
  assign feed_ready = w_free && beat_owed && !zero_fill;
  assign beats_after = in_burst ? beats_left - 1'b1 : owed_head;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      w_valid    <= 1'b0;
      beats_left <= '0;
      orphan     <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid    <= 1'b1;
        beats_left <= beats_after;
      end else if (m_axi_wready) begin
        w_valid <= 1'b0;
      end
      if (!rst_n) begin
        orphan <= 1'b1;
      end else if (idle) begin
        orphan <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= zero_fill ? '0 : feed_data;
      m_axi_wstrb <= zero_fill ? '0 : feed_strb;
      m_axi_wlast <= (beats_after == '0);
    end
  end

  assign idle = !ar_valid && !aw_valid && !w_valid && !beat_owed;

endmodule
