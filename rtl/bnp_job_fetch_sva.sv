// Checker for the job fetcher, bound into every instance. Synthesis reads skip it.
`ifndef SYNTHESIS

module bnp_job_fetch_sva
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TENANTS-1:0] pending,
    input logic [TENANTS-1:0] cpl_room,
    input logic [TENANTS-1:0] enable,
    input logic [TENANTS-1:0] hold,
    input logic take_valid,
    input logic [TENANT_W-1:0] take_tenant,
    input logic advance_valid,
    input logic [TENANTS-1:0] fetch_idle,

    input logic req_valid,
    input logic req_ready,
    input dma_req_t req,
    input logic beat_valid,
    input logic [CTX_W:0] route_wr,
    input logic [CTX_W:0] route_rd,

    input logic start_valid,
    input logic start_ready,
    input logic [TENANT_W-1:0] start_tenant,
    input logic [SLOT_W-1:0] start_slot,
    input job_info_t start_info,
    input status_e start_status,
    input field_e start_field,
    input logic [LAYER_W-1:0] start_layer,
    input logic free_valid,
    input logic [TENANT_W-1:0] free_tenant,
    input logic [SLOT_W-1:0] free_slot,
    input logic [TENANTS-1:0][SLOTS-1:0] slot_busy,
    input logic [TENANTS-1:0] fetching,

    input logic rd_valid,
    input logic rd_ready,
    input logic rd_data_valid,
    input logic fields_write_valid,
    input logic sums_write_valid
);
  logic [CTX_W:0] route_count;
  logic [TENANTS-1:0] takeable;
  logic [TENANTS-1:0] takeable_q;

  assign route_count = route_wr - route_rd;
  assign takeable = pending & cpl_room & enable & ~hold;

  always_ff @(posedge clk) begin
    takeable_q <= takeable;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Tenant take
  a_take_eligible :
  assert property (take_valid |-> takeable_q[take_tenant]);
  a_take_marks_busy :
  assert property (take_valid |-> !fetch_idle[take_tenant]);
  a_fetch_limit :
  assert property ($countones(fetching) <= CONTEXTS);

  // Read requests
  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));
  a_req_shape :
  assert property (req_valid |-> req.slot_valid && req.addr[BEAT_SHIFT-1:0] == '0 &&
                   req.beats_m1 < AXI_LEN_W'(2 * MAX_LAYERS));

  // Routing FIFO
  a_route_bound :
  assert property (route_count <= (CTX_W + 1)'(CONTEXTS));
  a_route_beat_owned :
  assert property (beat_valid |-> route_count != '0);

  // Hand-over and slots
  a_start_stable :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      {start_tenant, start_slot, start_info, start_status, start_field, start_layer}
  ));
  a_start_slot_busy :
  assert property (start_valid |-> slot_busy[start_tenant][start_slot]);
  a_free_slot_busy :
  assert property (free_valid |-> slot_busy[free_tenant][free_slot]);
  a_start_field :
  assert property (start_valid && start_status != ST_DESC |-> start_field == FLD_NONE);

  // Descriptor table port
  a_table_write_wins :
  assert property (fields_write_valid || sums_write_valid |-> !rd_ready);
  a_table_read_data :
  assert property (rd_data_valid == $past(rd_valid && rd_ready));

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !take_valid && !req_valid && !start_valid &&
                   !advance_valid && !rd_data_valid);

endmodule

bind bnp_job_fetch bnp_job_fetch_sva u_job_fetch_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .pending           (ring.pending),
    .cpl_room          (ring.cpl_room),
    .enable            (cfg.enable),
    .hold              (ctrl.hold),
    .take_valid        (take_valid),
    .take_tenant       (take_tenant),
    .advance_valid     (advance_valid),
    .fetch_idle        (ctrl.fetch_idle),
    .req_valid         (req_valid),
    .req_ready         (desc_rd.req_ready),
    .req               (req),
    .beat_valid        (desc_rd.beat_valid),
    .route_wr          (route_wr),
    .route_rd          (route_rd),
    .start_valid       (start_valid),
    .start_ready       (job.start_ready),
    .start_tenant      (start_tenant),
    .start_slot        (start_slot),
    .start_info        (start_info),
    .start_status      (start_status),
    .start_field       (start_field),
    .start_layer       (start_layer),
    .free_valid        (job.free_valid),
    .free_tenant       (job.free_tenant),
    .free_slot         (job.free_slot),
    .slot_busy         (slot_busy),
    .fetching          (fetching),
    .rd_valid          (desc.rd_valid),
    .rd_ready          (desc.rd_ready),
    .rd_data_valid     (desc.rd_data_valid),
    .fields_write_valid(fields_write_valid),
    .sums_write_valid  (sums_write_valid)
);

`endif
