// Jobs from the fetcher to the scheduler, and slots handed back. A job that failed
// validation arrives with its status and is completed without running.
interface bnp_job_if;
  import bnp_pkg::*;

  logic start_valid;
  logic start_ready;
  logic [TENANT_W-1:0] start_tenant;
  logic [SLOT_W-1:0] start_slot;
  job_info_t start_info;
  status_e start_status;
  field_e start_field;
  logic [LAYER_W-1:0] start_layer;

  logic free_valid;
  logic [TENANT_W-1:0] free_tenant;
  logic [SLOT_W-1:0] free_slot;

  modport fetch(
      output start_valid,
      input start_ready,
      output start_tenant,
      output start_slot,
      output start_info,
      output start_status,
      output start_field,
      output start_layer,
      input free_valid,
      input free_tenant,
      input free_slot
  );
  modport sched(
      input start_valid,
      output start_ready,
      input start_tenant,
      input start_slot,
      input start_info,
      input start_status,
      input start_field,
      input start_layer,
      output free_valid,
      output free_tenant,
      output free_slot
  );
endinterface
