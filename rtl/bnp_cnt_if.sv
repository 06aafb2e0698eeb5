// Counter events for the containment unit; each source drives its own group
interface bnp_cnt_if;
  import bnp_pkg::*;

  logic charge_valid;
  logic [TENANT_W-1:0] charge_tenant;
  logic [CHARGE_W-1:0] charge_cycles;

  logic rd_valid;
  logic [TENANT_W-1:0] rd_tenant;
  logic [AXI_LEN_W:0] rd_beats;
  logic wr_valid;
  logic [TENANT_W-1:0] wr_tenant;
  logic [AXI_LEN_W:0] wr_beats;
  logic deny_valid;
  logic [TENANT_W-1:0] deny_tenant;

  logic job_valid;
  logic [TENANT_W-1:0] job_tenant;
  logic job_error;
  logic drop_valid;
  logic [TENANT_W-1:0] drop_tenant;

  modport sched(output charge_valid, output charge_tenant, output charge_cycles);
  modport dma(
      output rd_valid,
      output rd_tenant,
      output rd_beats,
      output wr_valid,
      output wr_tenant,
      output wr_beats,
      output deny_valid,
      output deny_tenant
  );
  modport host(
      output job_valid,
      output job_tenant,
      output job_error,
      output drop_valid,
      output drop_tenant
  );
  modport contain(
      input charge_valid,
      input charge_tenant,
      input charge_cycles,
      input rd_valid,
      input rd_tenant,
      input rd_beats,
      input wr_valid,
      input wr_tenant,
      input wr_beats,
      input deny_valid,
      input deny_tenant,
      input job_valid,
      input job_tenant,
      input job_error,
      input drop_valid,
      input drop_tenant
  );
endinterface
