// Types shared by the job fetcher and its submodules
package bnp_fetch_pkg;
  import bnp_pkg::*;

  // Fetch contexts, one job each
  localparam int CONTEXTS = 4;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int TABLE_DEPTH = JOB_SLOTS * MAX_LAYERS;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  // Descriptor reads of one job
  typedef enum logic [1:0] {
    RD_JOB = 2'd0,
    RD_MODEL = 2'd1,
    RD_LAYERS = 2'd2
  } read_kind_e;

  // Owner of an outstanding descriptor read
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    read_kind_e kind;
  } route_t;

  // Outcome of one read of a job
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    status_e status;
    field_e field;
    logic [LAYER_W-1:0] layer;
  } fetch_result_t;

  // Layer entry fields decoded from the descriptor in the first stage
  typedef struct packed {
    layer_type_e ltype;
    wfmt_e gate_fmt;
    wfmt_e proj_fmt;
    fc_act_e fc_act;
    logic [DIM_W-1:0] in_width;
    logic [DIM_W-1:0] rec_width;
    logic [DIM_W-1:0] out_width;
    logic [DIM_W-1:0] cells;
    logic [DIM_W-1:0] proj;
    logic [ROW_W-1:0] gate_rows;
    logic [K_W-1:0] k_x;
    logic [K_W-1:0] k_h;
    logic [K_W-1:0] k_p;
    logic [AXI_ADDR_W-1:0] gate_wptr;
    logic [AXI_ADDR_W-1:0] gate_bptr;
    logic [AXI_ADDR_W-1:0] proj_wptr;
    logic [AXI_ADDR_W-1:0] proj_bptr;
    requant_t [7:0] gate_rq;
    requant_t proj_rq;
    requant_t out_rq;
    logic is_last;
  } layer_fields_t;

  // Layer entry fields built up over the later stages
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] x_base;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [AXI_ADDR_W-1:0] h_base;
    logic [AXI_ADDR_W-1:0] c_base;
    logic [CHARGE_W-1:0] charge;
    logic [STEP_BYTES_W-1:0] step_bytes;
  } layer_sums_t;

  // Job descriptor fields kept for the rest of the fetch
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic [GROUP_ID_W-1:0] stream_group;
    logic [FRAME_CNT_W-1:0] frames;
    logic [STREAMS-1:0] active_mask;
    logic [STREAMS-1:0] reset_mask;
    logic [AXI_ADDR_W-1:0] model_ptr;
    logic [AXI_ADDR_W-1:0] input_ptr;
    logic [AXI_ADDR_W-1:0] output_ptr;
    logic [AXI_ADDR_W-1:0] state_ptr;
    logic [AXI_ADDR_W-1:0] scratch_ptr;
  } fetch_job_t;

  function automatic status_e err_status(input dma_err_e err);
    if (err == DE_WINDOW) return ST_WINDOW;
    return ST_BUS;
  endfunction

  // A pointer must be 64-byte aligned and below 2^40. Only the bits outside the
  // address are looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bad_pointer(input logic [63:0] ptr);
    return (ptr[BEAT_SHIFT-1:0] != '0) || (ptr[63:AXI_ADDR_W] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
