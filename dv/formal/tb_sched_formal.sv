// Proof harness of the tenant scheduler: every input free after the first reset
module tb_sched_formal
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetcher
    input logic                     start_valid,
    input logic      [TENANT_W-1:0] start_tenant,
    input logic      [  SLOT_W-1:0] start_slot,
    input job_info_t                start_info,
    input status_e                  start_status,
    input field_e                   start_field,
    input logic      [ LAYER_W-1:0] start_layer,

    // Descriptor table
    input logic         rd_ready,
    input logic         rd_data_valid,
    input layer_entry_t rd_data,

    // Registers and containment
    input logic [  TENANTS-1:0][ WEIGHT_W-1:0] weight,
    input logic [  TENANTS-1:0][RWEIGHT_W-1:0] rweight,
    input logic [QUANTUM_W-1:0]                quantum,
    input logic [  TENANTS-1:0]                abort,
    input logic [  TENANTS-1:0]                silent,
    input logic [  TENANTS-1:0]                clear,

    // DMA and completion writer
    input logic [  TENANTS-1:0] bucket_ok,
    input logic [JOB_SLOTS-1:0] slot_busy,
    input logic                 cpl_ready,

    // Datapath units
    input logic [STEP_UNITS-1:0]                      cmd_ready,
    input logic [STEP_UNITS-1:0]                      done_valid,
    input logic [STEP_UNITS-1:0][          TAG_W-1:0] done_tag,
    input logic [STEP_UNITS-1:0][$bits(status_e)-1:0] done_status
);

  logic first_cycle = 1'b1;

  bnp_job_if job ();
  bnp_desc_if desc ();
  bnp_cfg_if cfg ();
  bnp_ctrl_if ctrl ();
  bnp_dmactl_if dmactl ();
  bnp_cnt_if cnt ();
  bnp_cpl_if cpl ();
  bnp_step_if step_opbuf ();
  bnp_step_if step_wdec ();
  bnp_step_if step_mac[ENGINES] ();
  bnp_step_if step_act[ENGINES] ();
  bnp_step_if step_cell[ENGINES] ();
  bnp_step_if step_state ();

  // Start from reset
  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Inputs
  assign job.start_valid = start_valid;
  assign job.start_tenant = start_tenant;
  assign job.start_slot = start_slot;
  assign job.start_info = start_info;
  assign job.start_status = start_status;
  assign job.start_field = start_field;
  assign job.start_layer = start_layer;
  assign desc.rd_ready = rd_ready;
  assign desc.rd_data_valid = rd_data_valid;
  assign desc.rd_data = rd_data;
  assign cfg.enable = '1;
  assign cfg.weight = weight;
  assign cfg.rweight = rweight;
  assign cfg.quantum = quantum;
  assign cfg.window = '0;
  assign cfg.bucket = '0;
  assign ctrl.abort = abort;
  assign ctrl.silent = silent;
  assign ctrl.clear = clear;
  assign dmactl.bucket_ok = bucket_ok;
  assign dmactl.slot_busy = slot_busy;
  assign dmactl.tenant_busy = '0;
  assign dmactl.quiet = 1'b0;
  assign cpl.ready = cpl_ready;

  assign step_opbuf.cmd_ready = cmd_ready[U_OPBUF];
  assign step_wdec.cmd_ready = cmd_ready[U_WDEC];
  assign step_state.cmd_ready = cmd_ready[U_STATE];
  assign step_opbuf.done_valid = done_valid[U_OPBUF];
  assign step_wdec.done_valid = done_valid[U_WDEC];
  assign step_state.done_valid = done_valid[U_STATE];
  assign step_opbuf.done_tag = done_tag[U_OPBUF];
  assign step_wdec.done_tag = done_tag[U_WDEC];
  assign step_state.done_tag = done_tag[U_STATE];
  assign step_opbuf.done_status = status_e'(done_status[U_OPBUF]);
  assign step_wdec.done_status = status_e'(done_status[U_WDEC]);
  assign step_state.done_status = status_e'(done_status[U_STATE]);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    localparam int UNIT_MAC = int'(U_MAC) + ENGINE_UNITS * e;
    localparam int UNIT_ACT = int'(U_ACT) + ENGINE_UNITS * e;
    localparam int UNIT_CELL = int'(U_CELL) + ENGINE_UNITS * e;

    assign step_mac[e].cmd_ready = cmd_ready[UNIT_MAC];
    assign step_act[e].cmd_ready = cmd_ready[UNIT_ACT];
    assign step_cell[e].cmd_ready = cmd_ready[UNIT_CELL];
    assign step_mac[e].done_valid = done_valid[UNIT_MAC];
    assign step_act[e].done_valid = done_valid[UNIT_ACT];
    assign step_cell[e].done_valid = done_valid[UNIT_CELL];
    assign step_mac[e].done_tag = done_tag[UNIT_MAC];
    assign step_act[e].done_tag = done_tag[UNIT_ACT];
    assign step_cell[e].done_tag = done_tag[UNIT_CELL];
    assign step_mac[e].done_status = status_e'(done_status[UNIT_MAC]);
    assign step_act[e].done_status = status_e'(done_status[UNIT_ACT]);
    assign step_cell[e].done_status = status_e'(done_status[UNIT_CELL]);
  end

  bnp_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job),
      .desc      (desc),
      .cfg       (cfg),
      .ctrl      (ctrl),
      .dmactl    (dmactl),
      .cnt       (cnt),
      .cpl       (cpl),
      .step_opbuf(step_opbuf),
      .step_wdec (step_wdec),
      .step_mac  (step_mac),
      .step_act  (step_act),
      .step_cell (step_cell),
      .step_state(step_state)
  );

endmodule
