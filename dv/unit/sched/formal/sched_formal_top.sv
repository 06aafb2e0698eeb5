// Formal top: bnp_sched with free inputs after an initial reset
module sched_formal_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     start_valid,
    output logic                     start_ready,
    input  logic      [TENANT_W-1:0] start_tenant,
    input  logic      [  SLOT_W-1:0] start_slot,
    input  job_info_t                start_info,
    input  status_e                  start_status,
    input  field_e                   start_field,
    input  logic      [ LAYER_W-1:0] start_layer,
    output logic                     free_valid,
    output logic      [TENANT_W-1:0] free_tenant,
    output logic      [  SLOT_W-1:0] free_slot,

    output logic                       rd_valid,
    input  logic                       rd_ready,
    output logic         [JSLOT_W-1:0] rd_slot,
    output logic         [LAYER_W-1:0] rd_layer,
    input  logic                       rd_data_valid,
    input  layer_entry_t               rd_data,

    input logic [  TENANTS-1:0][ WEIGHT_W-1:0] weight,
    input logic [  TENANTS-1:0][RWEIGHT_W-1:0] rweight,
    input logic [QUANTUM_W-1:0]                quantum,

    input  logic [TENANTS-1:0] abort_tenants,
    input  logic [TENANTS-1:0] silent,
    input  logic [TENANTS-1:0] clear,
    output logic [TENANTS-1:0] jobs_idle,
    output logic               wait_overrun,

    output logic                    take_valid,
    output logic [    TENANT_W-1:0] take_tenant,
    output logic [STEP_BYTES_W-1:0] take_bytes,
    input  logic [     TENANTS-1:0] bucket_ok,
    input  logic [   JOB_SLOTS-1:0] slot_busy,

    output logic                charge_valid,
    output logic [TENANT_W-1:0] charge_tenant,
    output logic [CHARGE_W-1:0] charge_cycles,

    output logic                    cpl_valid,
    input  logic                    cpl_ready,
    output logic     [TENANT_W-1:0] cpl_tenant,
    output cpl_rec_t                cpl_rec,

    output logic                                  cmd_valid,
    input  logic      [STEP_UNITS-1:0]            cmd_ready,
    output step_cmd_t                             cmd,
    input  logic      [STEP_UNITS-1:0]            done_valid,
    input  logic      [STEP_UNITS-1:0][TAG_W-1:0] done_tag,
    input  status_e                               done_status[STEP_UNITS],
    output logic                                  kill_valid,
    output logic      [     TAG_W-1:0]            kill_tag
);

  logic in_reset = 1'b1;

  always @(posedge clk) begin
    in_reset <= 1'b0;
  end

  always @(*) begin
    if (in_reset) begin
      assume (!rst_n);
    end
  end

  tb_sched_lint u_wrapper (.*);

endmodule
