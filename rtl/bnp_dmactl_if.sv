// Scheduler and containment view of the DMA: buckets, outstanding work, quiet period, tenant cut
interface bnp_dmactl_if;
  import bnp_pkg::*;

  logic take_valid;
  logic [TENANT_W-1:0] take_tenant;
  logic [STEP_BYTES_W-1:0] take_bytes;

  logic [TENANTS-1:0] bucket_ok;
  logic [JOB_SLOTS-1:0] slot_busy;
  logic [TENANTS-1:0] tenant_busy;
  logic quiet;
  logic [TENANTS-1:0] tenant_flush;

  modport sched(
      output take_valid,
      output take_tenant,
      output take_bytes,
      input bucket_ok,
      input slot_busy,
      input tenant_busy,
      input quiet
  );
  modport dma(
      input take_valid,
      input take_tenant,
      input take_bytes,
      output bucket_ok,
      output slot_busy,
      output tenant_busy,
      output quiet,
      input tenant_flush
  );
  modport contain(
      input take_valid,
      input take_tenant,
      input take_bytes,
      input bucket_ok,
      input slot_busy,
      input tenant_busy,
      input quiet,
      output tenant_flush
  );
  modport monitor(
      input take_valid,
      input take_tenant,
      input take_bytes,
      input bucket_ok,
      input slot_busy,
      input tenant_busy,
      input quiet,
      input tenant_flush
  );
endinterface
