// AXI4-Lite slave front end of the host interface. AW, W and AR are queued
// separately and handed to the register block one per cycle in the order they were
// accepted, a write counting as accepted once both its AW and W are in. Responses
// return through one queue in that same order, and counter accesses wait there for
// the containment unit's answer.
module bnp_host_axil
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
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
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Requests to the register block
    output logic                   issue_valid,
    output logic                   issue_write,
    output logic [LITE_ADDR_W-1:0] issue_addr,
    output logic [LITE_DATA_W-1:0] issue_wdata,
    output logic [LITE_STRB_W-1:0] issue_wstrb,

    // Answers from the register block, in issue order
    input logic                   done_valid,
    input logic                   done_write,
    input logic                   done_err,
    input logic [LITE_DATA_W-1:0] done_rdata,
    input logic                   done_forward,

    // Answers to forwarded counter accesses, in forwarding order
    input logic                   forward_valid,
    input logic [LITE_DATA_W-1:0] forward_rdata,
    input logic                   forward_err
);
  localparam int CHANNEL_DEPTH = 2;
  localparam int RESP_DEPTH = 8;
  localparam int RESP_COUNT_W = $clog2(RESP_DEPTH + 1);
  localparam int CHANNEL_COUNT_W = $clog2(CHANNEL_DEPTH + 1);
  // A read carries the number of writes accepted before it, modulo this width
  localparam int STAMP_W = 3;

  typedef struct packed {
    logic [LITE_DATA_W-1:0] data;
    logic [LITE_STRB_W-1:0] strb;
  } wbeat_t;

  typedef struct packed {
    logic [LITE_ADDR_W-1:0] addr;
    logic [STAMP_W-1:0] stamp;
  } read_t;

  typedef struct packed {
    logic write;
    logic err;
    logic [LITE_DATA_W-1:0] rdata;
    logic forward;
  } resp_t;

  typedef struct packed {
    logic err;
    logic [LITE_DATA_W-1:0] rdata;
  } forward_t;

  // Channel queues
  logic aw_push;
  logic aw_pop;
  logic aw_empty;
  logic aw_full;
  logic [CHANNEL_COUNT_W-1:0] aw_count;
  logic [LITE_ADDR_W-1:0] aw_head;

  logic w_push;
  logic w_empty;
  logic w_full;
  logic [CHANNEL_COUNT_W-1:0] w_count;
  wbeat_t w_head;

  logic ar_push;
  logic ar_pop;
  logic ar_empty;
  logic ar_full;
  logic [CHANNEL_COUNT_W-1:0] unused_ar_count;
  read_t ar_head;
  read_t ar_entry;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready = rst_n && !w_full;
  assign s_axil_arready = rst_n && !ar_full;

  assign aw_push = s_axil_awvalid && s_axil_awready;
  assign w_push = s_axil_wvalid && s_axil_wready;
  assign ar_push = s_axil_arvalid && s_axil_arready;

  bnp_host_fifo #(
      .WIDTH(LITE_ADDR_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_data(s_axil_awaddr),
      .pop      (aw_pop),
      .head     (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  bnp_host_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(CHANNEL_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_push),
      .push_data({s_axil_wdata, s_axil_wstrb}),
      .pop      (aw_pop),
      .head     (w_head),
      .empty    (w_empty),
      .full     (w_full),
      .count    (w_count)
  );

  bnp_host_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(CHANNEL_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_push),
      .push_data(ar_entry),
      .pop      (ar_pop),
      .head     (ar_head),
      .empty    (ar_empty),
      .full     (ar_full),
      .count    (unused_ar_count)
  );

  // Acceptance order
  // A write is complete when the later of its AW and W is taken. Issuing pops AW and W
  // together, so the occupancy difference tells which side is ahead. A write and a
  // read completed in the same cycle are ordered write first.
  logic write_complete;
  logic [STAMP_W-1:0] writes_complete;
  logic [STAMP_W-1:0] writes_issued;

  assign write_complete = (aw_push && w_push) || (aw_push && (w_count > aw_count)) ||
      (w_push && (aw_count > w_count));
  assign ar_entry = '{addr: s_axil_araddr, stamp: writes_complete + STAMP_W'(write_complete)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_complete <= '0;
      writes_issued   <= '0;
    end else begin
      writes_complete <= writes_complete + STAMP_W'(write_complete);
      writes_issued   <= writes_issued + STAMP_W'(aw_pop);
    end
  end

  // Issue
  logic [RESP_COUNT_W-1:0] in_flight;
  logic read_turn;
  logic write_ready;
  logic credit;
  logic resp_pop;

  assign read_turn = !ar_empty && (ar_head.stamp == writes_issued);
  assign write_ready = !aw_empty && !w_empty;
  assign credit = (in_flight < RESP_COUNT_W'(RESP_DEPTH));
  assign ar_pop = credit && read_turn;
  assign aw_pop = credit && !read_turn && write_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight   <= '0;
      issue_valid <= 1'b0;
    end else begin
      in_flight   <= in_flight + RESP_COUNT_W'(ar_pop || aw_pop) - RESP_COUNT_W'(resp_pop);
      issue_valid <= ar_pop || aw_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_pop || aw_pop) begin
      issue_write <= aw_pop;
      issue_addr  <= aw_pop ? aw_head : ar_head.addr;
      issue_wdata <= w_head.data;
      issue_wstrb <= aw_pop ? w_head.strb : '0;
    end
  end

  // Response queues
  // Issue credits keep both queues from overflowing
  logic unused_resp_full;
  logic unused_forward_full;
  logic [RESP_COUNT_W-1:0] unused_resp_count;
  logic [RESP_COUNT_W-1:0] unused_forward_count;
  resp_t resp_head;
  logic resp_empty;
  forward_t forward_head;
  logic forward_empty;
  logic forward_pop;

  bnp_host_fifo #(
      .WIDTH($bits(resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (done_valid),
      .push_data({done_write, done_err, done_rdata, done_forward}),
      .pop      (resp_pop),
      .head     (resp_head),
      .empty    (resp_empty),
      .full     (unused_resp_full),
      .count    (unused_resp_count)
  );

  bnp_host_fifo #(
      .WIDTH($bits(forward_t)),
      .DEPTH(RESP_DEPTH)
  ) u_forward_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (forward_valid),
      .push_data({forward_err, forward_rdata}),
      .pop      (forward_pop),
      .head     (forward_head),
      .empty    (forward_empty),
      .full     (unused_forward_full),
      .count    (unused_forward_count)
  );

  // Response channels
  // The next answer is loaded only when neither channel holds one, so B and R
  // handshakes follow the acceptance order strictly.
  logic channels_free;
  logic answer_err;
  logic [LITE_DATA_W-1:0] answer_rdata;
  logic b_valid;
  logic r_valid;

  // The valids are masked with rst_n so that no answer completes at the first edge of
  // a block reset, before the registers have cleared.
  assign s_axil_bvalid = b_valid && rst_n;
  assign s_axil_rvalid = r_valid && rst_n;

  assign channels_free = (!b_valid || s_axil_bready) && (!r_valid || s_axil_rready);
  assign resp_pop = channels_free && !resp_empty && (!resp_head.forward || !forward_empty);
  assign forward_pop = resp_pop && resp_head.forward;
  assign answer_err = resp_head.forward ? forward_head.err : resp_head.err;
  assign answer_rdata = answer_err ? '0 : (resp_head.forward ? forward_head.rdata : resp_head.rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid      <= 1'b0;
      r_valid      <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else begin
      if (s_axil_bready) begin
        b_valid <= 1'b0;
      end
      if (s_axil_rready) begin
        r_valid <= 1'b0;
      end
      if (resp_pop && resp_head.write) begin
        b_valid      <= 1'b1;
        s_axil_bresp <= answer_err ? RESP_SLVERR : RESP_OKAY;
      end
      if (resp_pop && !resp_head.write) begin
        r_valid      <= 1'b1;
        s_axil_rresp <= answer_err ? RESP_SLVERR : RESP_OKAY;
        s_axil_rdata <= answer_rdata;
      end
    end
  end

endmodule
