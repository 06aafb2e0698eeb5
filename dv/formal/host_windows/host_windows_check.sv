// Window registers on the cfg interface against a model of the register map built
// from the AXI-Lite transfers that the slave accepted
module host_windows_check
  import bnp_pkg::*;
  import bnp_host_window_pkg::*;
#(
    localparam int QUEUE_DEPTH = 2,
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic live,

    // AXI-Lite write channels
    input logic                   awvalid,
    input logic                   awready,
    input logic [LITE_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [LITE_DATA_W-1:0] wdata,
    input logic [LITE_STRB_W-1:0] wstrb,

    // A write leaves the slave queues for the register block
    input logic hand_on,

    input window_t [TENANTS-1:0][WINDOWS-1:0] window,

    input logic done_valid,
    input logic done_write,
    input logic done_err,

    // Slave and register block stages, tied to the model for the induction
    input logic [    COUNT_W-1:0]                              aw_count,
    input logic                                                aw_read_ptr,
    input logic                                                aw_write_ptr,
    input logic [QUEUE_DEPTH-1:0][            LITE_ADDR_W-1:0] aw_entries,
    input logic [    COUNT_W-1:0]                              w_count,
    input logic                                                w_read_ptr,
    input logic                                                w_write_ptr,
    input logic [QUEUE_DEPTH-1:0][LITE_DATA_W+LITE_STRB_W-1:0] w_entries,
    input logic                                                issue_valid,
    input logic                                                issue_write,
    input logic [LITE_ADDR_W-1:0]                              issue_addr,
    input logic [LITE_DATA_W-1:0]                              issue_wdata,
    input logic [LITE_STRB_W-1:0]                              issue_wstrb,
    input logic                                                exec_valid,
    input logic                                                exec_write,
    input logic [LITE_ADDR_W-1:0]                              exec_addr,
    input logic [LITE_DATA_W-1:0]                              exec_wdata,
    input logic [LITE_STRB_W-1:0]                              exec_wstrb
);

  // Model of the accepted writes and the windows they make
  logic [QUEUE_DEPTH-1:0][LITE_ADDR_W-1:0] aw_queue;
  logic [QUEUE_DEPTH-1:0][LITE_DATA_W+LITE_STRB_W-1:0] w_queue;
  logic [COUNT_W-1:0] aw_held;
  logic [COUNT_W-1:0] w_held;
  logic issue_model_valid;
  write_t issue_model;
  logic exec_model_valid;
  write_t exec_model;
  logic done_window;
  logic done_page;
  window_t [TENANTS-1:0][WINDOWS-1:0] model;

  bnp_host_window_model u_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .awvalid    (awvalid),
      .awready    (awready),
      .awaddr     (awaddr),
      .wvalid     (wvalid),
      .wready     (wready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .hand_on    (hand_on),
      .model      (model),
      .aw_queue   (aw_queue),
      .w_queue    (w_queue),
      .aw_held    (aw_held),
      .w_held     (w_held),
      .issue_valid(issue_model_valid),
      .issue      (issue_model),
      .exec_valid (exec_model_valid),
      .exec       (exec_model),
      .done_window(done_window),
      .done_page  (done_page)
  );

  window_t [TENANTS-1:0][WINDOWS-1:0] past_window;
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_window <= window;
    past_rst_n  <= rst_n;
  end

  // Properties
  always_comb begin
    if (live) begin
      // Windows change only by an accepted write to their own register, merged under
      // its strobes, or by a block reset
      a_window_model : assert (window == model);

      // A write is handed on only once both its address and data are in
      a_hand_on_complete : assert (!hand_on || (aw_held != '0 && w_held != '0));

      // A window write is answered OKAY, and a refused write changes no window
      a_window_okay : assert (!done_window || (done_valid && done_write && !done_err));
      a_refused_no_change :
      assert (!(past_rst_n && done_valid && done_write && done_err) || (window == past_window));

      // Model stages agree with the slave and the register block. The pointer sums are
      // one bit wide, as the slave queues are two deep.
      a_aw_held : assert (aw_held == aw_count && aw_held <= COUNT_W'(QUEUE_DEPTH));
      a_w_held : assert (w_held == w_count && w_held <= COUNT_W'(QUEUE_DEPTH));
      a_aw_ptr : assert (aw_write_ptr == 1'(aw_read_ptr + aw_held));
      a_w_ptr : assert (w_write_ptr == 1'(w_read_ptr + w_held));
      a_issue_stage :
      assert (issue_model_valid ? (issue_valid && issue_write && issue_addr == issue_model.addr &&
          issue_wdata == issue_model.data && issue_wstrb == issue_model.strb) :
          (!issue_valid || !issue_write));
      a_exec_stage :
      assert (exec_model_valid ? (exec_valid && exec_write && exec_addr == exec_model.addr &&
          exec_wdata == exec_model.data && exec_wstrb == exec_model.strb) :
          (!exec_valid || !exec_write));

      // Reachability
      c_window_seen : cover (done_window && window != past_window);
      c_window_enabled :
      cover (window[TENANTS-1][WINDOWS-1].rd_en && window[TENANTS-1][WINDOWS-1].wr_en);
      c_write_refused : cover (past_rst_n && done_valid && done_write && done_err);
      c_page_refused : cover (done_page && done_err);
    end
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    always_comb begin
      if (live && COUNT_W'(i) < aw_held) begin
        a_aw_entry : assert (aw_queue[i] == aw_entries[aw_read_ptr^1'(i)]);
      end
      if (live && COUNT_W'(i) < w_held) begin
        a_w_entry : assert (w_queue[i] == w_entries[w_read_ptr^1'(i)]);
      end
    end
  end

endmodule
