// Window registers rebuilt from the AXI4-Lite writes the slave accepted. Accepted AW
// and W transfers wait in two-deep queues until the slave hands the write on, then pass
// an issue and an execute stage, as in the register block, and a window write updates
// the model through the register map of bnp_host_window_pkg. The host interface checker
// and the window proof both compare the cfg windows with this model.
module bnp_host_window_model
  import bnp_pkg::*;
  import bnp_host_window_pkg::*;
#(
    localparam int QUEUE_DEPTH = 2,
    localparam int HELD_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   awvalid,
    input logic                   awready,
    input logic [LITE_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic [LITE_DATA_W-1:0] wdata,
    input logic [LITE_STRB_W-1:0] wstrb,
    input logic                   hand_on,

    output window_t [TENANTS-1:0][WINDOWS-1:0] model,

    // Queue and stage state
    output logic   [QUEUE_DEPTH-1:0][            LITE_ADDR_W-1:0] aw_queue,
    output logic   [QUEUE_DEPTH-1:0][LITE_DATA_W+LITE_STRB_W-1:0] w_queue,
    output logic   [     HELD_W-1:0]                              aw_held,
    output logic   [     HELD_W-1:0]                              w_held,
    output logic                                                  issue_valid,
    output write_t                                                issue,
    output logic                                                  exec_valid,
    output write_t                                                exec,
    output logic                                                  done_window,
    output logic                                                  done_page
);
  localparam int WINDOW_W = $clog2(WINDOWS);

  logic aw_take;
  logic w_take;
  logic [TENANT_W-1:0] exec_tenant;
  logic [WINDOW_W-1:0] exec_window;

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign exec_tenant = tenant_of(exec.addr[11:6]);
  assign exec_window = exec.addr[4+:WINDOW_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= '0;
      w_held <= '0;
      issue_valid <= 1'b0;
      exec_valid <= 1'b0;
      done_window <= 1'b0;
      done_page <= 1'b0;
      for (int t = 0; t < TENANTS; t++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          model[t][w] <= '{base: '0, limit: '0, rd_en: 1'b0, wr_en: 1'b0};
        end
      end
    end else begin
      // Queues
      if (hand_on) begin
        aw_queue[0] <= aw_queue[1];
        w_queue[0]  <= w_queue[1];
      end
      if (aw_take) begin
        aw_queue[aw_held-HELD_W'(hand_on)] <= awaddr;
      end
      if (w_take) begin
        w_queue[w_held-HELD_W'(hand_on)] <= {wdata, wstrb};
      end
      aw_held <= aw_held + HELD_W'(aw_take) - HELD_W'(hand_on);
      w_held <= w_held + HELD_W'(w_take) - HELD_W'(hand_on);

      // Issue and execute stages
      issue_valid <= hand_on;
      if (hand_on) begin
        issue <= '{
            addr: aw_queue[0],
            data: w_queue[0][LITE_STRB_W+:LITE_DATA_W],
            strb: w_queue[0][LITE_STRB_W-1:0]
        };
      end
      exec_valid <= issue_valid;
      exec <= issue;
      done_window <= exec_valid && is_window(exec.addr);
      done_page <= exec_valid && (exec.addr[LITE_ADDR_W-1:PAGE_4K_SHIFT] != '0);

      // Register write
      if (exec_valid && is_window(exec.addr)) begin
        model[exec_tenant][exec_window] <= written(model[exec_tenant][exec_window], exec);
      end
    end
  end

endmodule
