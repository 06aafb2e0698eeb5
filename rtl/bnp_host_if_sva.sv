// Checker for bnp_host_if: AXI4-Lite handshakes, response order, writer queue, windows
module bnp_host_if_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [LITE_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    input logic read_pending,
    input logic read_turn,
    input logic write_ready,
    input logic [3:0] in_flight,

    input logic cpl_ready,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input dma_req_t wr_req,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [AXI_DATA_W-1:0] wr_data,
    input logic [AXI_STRB_W-1:0] wr_strb,
    input logic wr_resp_valid,
    input logic [2:0] writer_occupancy,

    input logic [TENANTS-1:0] clear_now,
    input logic [TENANTS-1:0] writer_busy,

    input logic                                   s_axil_awvalid,
    input logic    [LITE_ADDR_W-1:0]              s_axil_awaddr,
    input logic                                   s_axil_wvalid,
    input logic    [LITE_DATA_W-1:0]              s_axil_wdata,
    input logic    [LITE_STRB_W-1:0]              s_axil_wstrb,
    input logic                                   hand_on,
    input window_t [    TENANTS-1:0][WINDOWS-1:0] window,
    input logic                                   done_valid,
    input logic                                   done_write,
    input logic                                   done_err
);
  localparam int RESP_DEPTH = 8;
  localparam int WRITER_DEPTH = 4;
  localparam int CHANNEL_DEPTH = 2;
  localparam int HELD_W = $clog2(CHANNEL_DEPTH + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing offered in block reset. These override the default disable, which would
  // otherwise switch them off exactly when they apply.
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_valid_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  // Responses held until taken
  a_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_one_channel :
  assert property (!(s_axil_bvalid && s_axil_rvalid));
  a_err_reads_zero :
  assert property (s_axil_rvalid && s_axil_rresp != RESP_OKAY |-> s_axil_rdata == '0);

  // Acceptance order bookkeeping
  a_write_behind_read :
  assert property (read_pending && !read_turn |-> write_ready);
  a_credit :
  assert property (in_flight <= 4'(RESP_DEPTH));

  // Completion write client
  a_req_stable :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req));
  a_data_stable :
  assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ) && $stable(
      wr_strb
  ));
  a_req_shape :
  assert property (wr_req_valid |-> wr_req.beats_m1 == '0 && !wr_req.slot_valid &&
      wr_req.addr[BEAT_SHIFT-1:0] == '0);
  a_strb_lane :
  assert property (wr_data_valid |-> $countones(wr_strb) == CPL_BYTES);
  a_writer_bound :
  assert property (writer_occupancy <= 3'(WRITER_DEPTH));
  a_writer_ready :
  assert property (cpl_ready == (writer_occupancy < 3'(WRITER_DEPTH)));
  a_resp_owed :
  assert property (wr_resp_valid |-> writer_occupancy != '0);
  a_clear_idle :
  assert property ((clear_now & writer_busy) == '0);

  // Model of the accepted writes and the windows they make
  logic [HELD_W-1:0] aw_held;
  logic [HELD_W-1:0] w_held;
  logic done_window;
  window_t [TENANTS-1:0][WINDOWS-1:0] model;

  bnp_host_window_model u_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .awvalid    (s_axil_awvalid),
      .awready    (s_axil_awready),
      .awaddr     (s_axil_awaddr),
      .wvalid     (s_axil_wvalid),
      .wready     (s_axil_wready),
      .wdata      (s_axil_wdata),
      .wstrb      (s_axil_wstrb),
      .hand_on    (hand_on),
      .model      (model),
      .aw_queue   (),
      .w_queue    (),
      .aw_held    (aw_held),
      .w_held     (w_held),
      .issue_valid(),
      .issue      (),
      .exec_valid (),
      .exec       (),
      .done_window(done_window),
      .done_page  ()
  );

  // Windows change only by an accepted write to their own register, or a block reset
  a_window_model :
  assert property (window == model);
  a_hand_on_complete :
  assert property (hand_on |-> aw_held != '0 && w_held != '0);
  a_window_okay :
  assert property (done_window |-> done_valid && done_write && !done_err);
  a_refused_no_change :
  assert property (done_valid && done_write && done_err |-> $stable(window));

endmodule

bind bnp_host_if bnp_host_if_sva u_host_if_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wready   (s_axil_wready),
    .s_axil_arready  (s_axil_arready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .read_pending    (!u_axil.ar_empty),
    .read_turn       (u_axil.read_turn),
    .write_ready     (u_axil.write_ready),
    .in_flight       (u_axil.in_flight),
    .cpl_ready       (cpl.ready),
    .wr_req_valid    (cpl_wr.req_valid),
    .wr_req_ready    (cpl_wr.req_ready),
    .wr_req          (cpl_wr.req),
    .wr_data_valid   (cpl_wr.data_valid),
    .wr_data_ready   (cpl_wr.data_ready),
    .wr_data         (cpl_wr.data),
    .wr_strb         (cpl_wr.strb),
    .wr_resp_valid   (cpl_wr.resp_valid),
    .writer_occupancy(u_cpl.occupancy),
    .clear_now       (clear_now),
    .writer_busy     (writer_busy),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .hand_on         (u_axil.aw_pop),
    .window          (cfg.window),
    .done_valid      (u_regs.done_valid),
    .done_write      (u_regs.done_write),
    .done_err        (u_regs.done_err)
);
