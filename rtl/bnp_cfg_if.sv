// Global configuration registers as held by the host interface
interface bnp_cfg_if;
  import bnp_pkg::*;

  logic [TENANTS-1:0] enable;
  logic [TENANTS-1:0][WEIGHT_W-1:0] weight;
  logic [TENANTS-1:0][RWEIGHT_W-1:0] rweight;
  logic [QUANTUM_W-1:0] quantum;
  window_t [TENANTS-1:0][WINDOWS-1:0] window;
  bucket_cfg_t [TENANTS-1:0] bucket;

  modport host(
      output enable,
      output weight,
      output rweight,
      output quantum,
      output window,
      output bucket
  );
  modport user(
      input enable,
      input weight,
      input rweight,
      input quantum,
      input window,
      input bucket
  );
endinterface
