// Types shared by the weight decoder modules
package bnp_wdec_pkg;
  import bnp_pkg::*;

  // Step fields kept in the weight decoder's command queue
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    layer_type_e ltype;
    wfmt_e gate_fmt;
    wfmt_e proj_fmt;
    logic [DIM_W-1:0] in_width;
    logic [DIM_W-1:0] rec_width;
    logic [DIM_W-1:0] cells;
    logic [DIM_W-1:0] proj;
    logic [ROW_W-1:0] gate_rows;
    logic [K_W-1:0] k_x;
    logic [K_W-1:0] gate_groups;
    logic [K_W-1:0] k_p;
    logic [AXI_ADDR_W-1:0] gate_wptr;
    logic [AXI_ADDR_W-1:0] gate_bptr;
    logic [AXI_ADDR_W-1:0] proj_wptr;
    logic [AXI_ADDR_W-1:0] proj_bptr;
  } entry_t;

endpackage
