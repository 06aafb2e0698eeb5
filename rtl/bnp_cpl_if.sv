// Completion records from the scheduler to the host interface's completion writer
interface bnp_cpl_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  logic [TENANT_W-1:0] tenant;
  cpl_rec_t rec;

  modport source(output valid, output tenant, output rec, input ready);
  modport sink(input valid, input tenant, input rec, output ready);
endinterface
