// Write data feed: reads the beats of every accepted write burst from its client's
// buffer in address order and hands them to the bus stage. A beat read from a buffer
// goes straight to the bus stage when it is free, and waits in a two-beat skid queue
// otherwise.
module bnp_dma_wfeed
  import bnp_pkg::*;
#(
    localparam int BURST_W = $clog2(AXI_MAX_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // accepted write addresses
    input logic               aw_accept,
    input logic               aw_client,
    input logic [BURST_W-1:0] aw_beats_m1,

    // client buffers
    input  logic [WR_CLIENTS-1:0]                 fill_open,
    input  logic [WR_CLIENTS-1:0]                 fill_bank,
    input  logic [WR_CLIENTS-1:0]                 drain_bank,
    output logic [WR_CLIENTS-1:0]                 read_en,
    input  logic [WR_CLIENTS-1:0][AXI_DATA_W-1:0] read_data,
    input  logic [WR_CLIENTS-1:0][AXI_STRB_W-1:0] read_strb,

    // beats for the bus stage
    output logic                  feed_valid,
    output logic [AXI_DATA_W-1:0] feed_data,
    output logic [AXI_STRB_W-1:0] feed_strb,
    input  logic                  feed_ready
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH) + 1;

  typedef struct packed {
    logic client;
    logic [BURST_W-1:0] beats_m1;
  } order_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // bursts in address order
  order_t order_head;
  logic order_empty;
  logic issue;
  logic [BURST_W-1:0] beat;

  bnp_dma_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(AXI_MAX_WRITES)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_accept),
      .push_data({aw_client, aw_beats_m1}),
      .pop      (issue && (beat == order_head.beats_m1)),
      .head     (order_head),
      .empty    (order_empty),
      .full     (),
      .count    ()
  );

  // buffer reads, credited against the skid queue
  logic [SKID_COUNT_W-1:0] skid_count;
  logic                    read_pending;
  logic                    read_client;

  logic                    yield;

  // The first read of a burst gives way to buffer writes on the same bank. The two
  // sides then alternate banks for the rest of the burst, so the write port keeps
  // one beat per cycle.
  assign yield = (beat == '0) && fill_open[order_head.client] &&
      (fill_bank[order_head.client] == drain_bank[order_head.client]);
  assign issue = !order_empty && !yield &&
      (skid_count + SKID_COUNT_W'(read_pending) < SKID_COUNT_W'(SKID_DEPTH));

  always_comb begin
    read_en = '0;
    read_en[order_head.client] = issue;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat         <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= issue;
      if (issue) begin
        beat <= (beat == order_head.beats_m1) ? '0 : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_client <= order_head.client;
    end
  end

  // skid queue, passed by a beat that finds it empty and the bus stage ready
  beat_t read_beat;
  beat_t skid_head;
  logic  skid_empty;

  assign read_beat = {read_strb[read_client], read_data[read_client]};

  bnp_dma_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending && !(skid_empty && feed_ready)),
      .push_data(read_beat),
      .pop      (!skid_empty && feed_ready),
      .head     (skid_head),
      .empty    (skid_empty),
      .full     (),
      .count    (skid_count)
  );

  assign feed_valid = !skid_empty || read_pending;
  assign feed_data  = skid_empty ? read_beat.data : skid_head.data;
  assign feed_strb  = skid_empty ? read_beat.strb : skid_head.strb;

endmodule
