// Checker for bnp_contain: reset sequence and counter access timing
module bnp_contain_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TENANTS-1:0] reset_req,
    input logic [TENANTS-1:0] in_reset,
    input logic [TENANTS-1:0] clear,
    input logic [TENANTS-1:0] fetch_idle,
    input logic [TENANTS-1:0] jobs_idle,
    input logic [TENANTS-1:0] tenant_busy,
    input logic [TENANTS-1:0] tenant_flush,
    input logic [TENANTS-1:0] hold,
    input logic [TENANTS-1:0] abort,
    input logic [TENANTS-1:0] silent,
    input logic [TENANTS-1:0] drain_req,
    input logic [TENANTS-1:0] abort_req,

    input logic req_valid,
    input logic resp_valid
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    a_reset_starts :
    assert property (reset_req[t] |=> in_reset[t]);
    a_clear_in_reset :
    assert property (clear[t] |-> in_reset[t]);
    a_clear_pulse :
    assert property (clear[t] |=> !clear[t]);
    a_clear_idle :
    assert property (clear[t] && !$past(
        clear[t]
    ) |-> $past(
        jobs_idle[t] && fetch_idle[t] && !tenant_busy[t]
    ));
    a_leave_after_clear :
    assert property ($fell(in_reset[t]) |-> $past(clear[t]));
    a_clear_leaves :
    assert property (clear[t] && !reset_req[t] |=> !in_reset[t]);

    // DMA cut from the cycle after the request until the clear pulse
    a_flush_starts :
    assert property (reset_req[t] |=> tenant_flush[t]);
    a_flush_in_reset :
    assert property (tenant_flush[t] |-> in_reset[t]);
    a_flush_ends :
    assert property (in_reset[t] && !clear[t] |=> tenant_flush[t]);
  end

  a_hold :
  assert property (hold == (drain_req | abort_req | in_reset));
  a_abort :
  assert property (abort == (abort_req | in_reset));
  a_silent :
  assert property (silent == in_reset);
  a_answer :
  assert property (req_valid |=> ##1 resp_valid);
  a_no_stray_answer :
  assert property (resp_valid |-> $past(req_valid, 2));

endmodule

bind bnp_contain bnp_contain_sva u_contain_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .reset_req   (ctrl.reset_req),
    .in_reset    (ctrl.in_reset),
    .clear       (ctrl.clear),
    .fetch_idle  (ctrl.fetch_idle),
    .jobs_idle   (ctrl.jobs_idle),
    .tenant_busy (dma_status.tenant_busy),
    .tenant_flush(dma_status.tenant_flush),
    .hold        (ctrl.hold),
    .abort       (ctrl.abort),
    .silent      (ctrl.silent),
    .drain_req   (ctrl.drain_req),
    .abort_req   (ctrl.abort_req),
    .req_valid   (reg_bus.req_valid),
    .resp_valid  (reg_bus.resp_valid)
);
