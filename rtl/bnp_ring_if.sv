// Descriptor rings as the fetcher sees them. A take starts the fetch of the entry at
// the tenant's head and reserves one completion ring entry; the head moves by one when
// that entry's read has returned.
interface bnp_ring_if;
  import bnp_pkg::*;

  logic [TENANTS-1:0][AXI_ADDR_W-1:0] base;
  logic [TENANTS-1:0][RING_IDX_W-1:0] head;
  logic [TENANTS-1:0] pending;
  logic [TENANTS-1:0] cpl_room;

  logic take_valid;
  logic [TENANT_W-1:0] take_tenant;
  logic advance_valid;
  logic [TENANT_W-1:0] advance_tenant;

  modport host(
      output base,
      output head,
      output pending,
      output cpl_room,
      input take_valid,
      input take_tenant,
      input advance_valid,
      input advance_tenant
  );
  modport fetch(
      input base,
      input head,
      input pending,
      input cpl_room,
      output take_valid,
      output take_tenant,
      output advance_valid,
      output advance_tenant
  );
endinterface
