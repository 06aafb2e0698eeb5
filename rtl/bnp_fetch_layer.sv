// Layer descriptor pipeline. Each layer is checked in validation order, and the
// decoded descriptor fields of a layer that passes go to the descriptor table in the
// second stage, once its checks are decided. Its region bases, charge and step bytes
// are built up over four more stages and written last. Running sums over the layers of
// a job are kept per context, and the first failure of a job is kept for its end.
module bnp_fetch_layer
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    input logic [CTX_W-1:0] job_ctx,
    input logic [FRAME_CNT_W-1:0] job_frames,
    input logic [AXI_ADDR_W-1:0] job_input_ptr,
    input logic [AXI_ADDR_W-1:0] job_output_ptr,
    input logic [AXI_ADDR_W-1:0] job_state_ptr,
    input logic [AXI_ADDR_W-1:0] job_scratch_ptr,

    input logic launch_valid,
    input logic [CTX_W-1:0] launch_ctx,
    input logic [LAYER_W-1:0] launch_layer,
    input logic launch_last,
    input dma_err_e launch_err,
    input layer_desc_t launch_desc,

    input logic [CONTEXTS-1:0][JSLOT_W-1:0] ctx_jslot,

    output logic fields_write_busy,
    output logic fields_write_valid,
    output logic [TABLE_ADDR_W-1:0] fields_write_addr,
    output layer_fields_t fields_write_data,

    output logic sums_write_valid,
    output logic [TABLE_ADDR_W-1:0] sums_write_addr,
    output layer_sums_t sums_write_data,

    output logic end_valid,
    output fetch_result_t end_result
);
  localparam int GATE_RQS_LSTM = 8;
  localparam int GATE_RQS_GRU = 6;
  localparam int MAX_CELLS_LSTM = MAX_ROWS / 4;
  localparam int MAX_CELLS_GRU = MAX_ROWS / 3;
  localparam int KSUM_W = $clog2(MAX_COLS) + 1;
  localparam int KCOUNT_W = 8;
  localparam int STATE_SUM_W = 16;
  localparam int SCRATCH_SUM_W = 22;
  localparam int FRAME_COLS_W = FRAME_CNT_W + ROW_W;
  localparam int WPROD_W = ROW_W + KSUM_W;
  localparam int CPROD_W = ROW_W + KCOUNT_W;
  localparam int WBYTES_W = WPROD_W + 2;
  localparam int ADDR_LOW_W = 32;
  localparam int ADDR_HIGH_W = AXI_ADDR_W - ADDR_LOW_W;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [LAYER_W-1:0] layer;
    logic last;
  } layer_tag_t;

  // Failed checks, in validation order
  typedef struct packed {
    logic type_bits;
    logic in_width;
    logic cells;
    logic proj;
    logic k_x;
    logic k_h;
    logic k_p;
    logic chain;
    logic gate_wptr;
    logic gate_bptr;
    logic proj_wptr;
    logic proj_bptr;
    logic shift;
  } layer_bad_t;

  // Per-context job state
  logic [CONTEXTS-1:0][FRAME_CNT_W-1:0] ctx_frames;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_output;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_state;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_scratch;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_prev_out;
  logic [CONTEXTS-1:0][DIM_W-1:0] ctx_prev_width;
  logic [CONTEXTS-1:0][STATE_SUM_W-1:0] ctx_state_sum;
  logic [CONTEXTS-1:0][SCRATCH_SUM_W-1:0] ctx_scratch_sum;
  logic [CONTEXTS-1:0] ctx_failed;
  fetch_result_t [CONTEXTS-1:0] ctx_fail;

  // Stage 1 decode
  // Reserved and ignored fields of the descriptor are never read
  /* verilator lint_off UNUSEDSIGNAL */
  layer_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_lstm;
  logic is_plstm;
  logic is_gru;
  logic is_fc;
  logic [DIM_W-1:0] rec_width;
  logic [DIM_W-1:0] out_width;
  logic [DIM_W-1:0] cell_recs;
  logic [ROW_W-1:0] gate_rows;
  logic gate_rows_bad;
  logic [GATE_RQS_LSTM-1:0] gate_rq_used;
  logic [GATE_RQS_LSTM-1:0] gate_shift_bad;
  logic out_rq_used;
  layer_bad_t bad;

  logic s1_valid;
  layer_tag_t s1_tag;
  dma_err_e s1_err;
  layer_fields_t s1_fields;
  layer_bad_t s1_bad;
  logic [DIM_W:0] s1_in_rec;
  logic [DIM_W-1:0] s1_k_gate;
  logic [DIM_W-1:0] s1_cell_recs;
  logic [ROW_W-1:0] s1_gate_share;
  logic [ROW_W-1:0] s1_proj_share;

  // Stage 2 outcome
  field_e field;
  status_e status;

  logic s2_valid;
  layer_tag_t s2_tag;
  logic s2_write;
  wfmt_e s2_gate_fmt;
  wfmt_e s2_proj_fmt;
  logic [DIM_W-1:0] s2_rec_width;
  logic [ROW_W-1:0] s2_gate_rows;
  logic [KSUM_W-1:0] s2_k_proj;
  logic [KSUM_W-1:0] s2_k_gate;
  logic [KCOUNT_W-1:0] s2_kcount_gate;
  logic [KCOUNT_W-1:0] s2_kcount_proj;
  logic [ROW_W-1:0] s2_proj_rows;
  logic [ROW_W-1:0] s2_gate_charge_rows;
  logic [ROW_W-1:0] s2_proj_charge_rows;
  logic [ROW_W:0] s2_rows_sum;
  logic [DIM_W:0] s2_io_sum;
  logic [STATE_SUM_W-1:0] s2_rc_sum;
  logic [FRAME_COLS_W-1:0] s2_frame_cols;
  logic [DIM_W-1:0] s2_cell_recs;

  // Stage 3 products and running sums
  logic s3_valid;
  layer_tag_t s3_tag;
  logic s3_write;
  wfmt_e s3_gate_fmt;
  wfmt_e s3_proj_fmt;
  logic [DIM_W-1:0] s3_rec_width;
  logic [WPROD_W-1:0] s3_wprod_gate;
  logic [WPROD_W-1:0] s3_wprod_proj;
  logic [CPROD_W-1:0] s3_charge_gate;
  logic [CPROD_W-1:0] s3_charge_proj;
  logic [STATE_SUM_W-1:0] s3_state_off;
  logic [SCRATCH_SUM_W-1:0] s3_scratch_off;
  logic [DIM_W+2:0] s3_iro_sum;
  logic [ROW_W:0] s3_rows_sum;
  logic [DIM_W-1:0] s3_cell_recs;

  // Stage 4 bytes and bases
  logic s4_valid;
  layer_tag_t s4_tag;
  logic s4_write;
  logic [DIM_W-1:0] s4_rec_width;
  logic [CHARGE_W-1:0] s4_charge;
  logic [WBYTES_W-1:0] s4_wbytes_gate;
  logic [WBYTES_W-1:0] s4_wbytes_proj;
  logic [STEP_BYTES_W-1:0] s4_io_bytes;
  logic [ROW_W:0] s4_rows_sum;
  logic [ADDR_HIGH_W-1:0] s4_h_high;
  logic [ADDR_LOW_W:0] s4_h_low;
  logic [ADDR_HIGH_W-1:0] s4_out_high;
  logic [ADDR_LOW_W:0] s4_out_low;
  logic [AXI_ADDR_W-1:0] s4_h_base;
  logic [AXI_ADDR_W-1:0] s4_out_base;

  // Stage 5
  logic s5_valid;
  layer_tag_t s5_tag;
  logic s5_write;
  logic [AXI_ADDR_W-1:0] s5_x_base;
  logic [AXI_ADDR_W-1:0] s5_out_base;
  logic [AXI_ADDR_W-1:0] s5_h_base;
  logic [CHARGE_W-1:0] s5_charge;
  logic [STEP_BYTES_W-1:0] s5_weight_bytes;
  logic [STEP_BYTES_W-1:0] s5_other_bytes;
  logic [ADDR_LOW_W:0] s5_c_low;

  function automatic logic [KCOUNT_W-1:0] kcount(input logic [K_W-1:0] k);
    logic [K_W-1:0] groups;
    groups = k >> LANE_W;
    if (groups < K_W'(ACT_CHUNKS)) return KCOUNT_W'(ACT_CHUNKS);
    return groups[KCOUNT_W-1:0];
  endfunction

  function automatic logic [WBYTES_W-1:0] weight_bytes(input logic [WPROD_W-1:0] prod,
                                                       input wfmt_e fmt);
    if (fmt == WF_INT8) return WBYTES_W'({prod, 1'b0});
    return WBYTES_W'(prod) + WBYTES_W'(prod >> 2);
  endfunction

  function automatic logic not_lanes(input logic [DIM_W-1:0] value);
    return value == '0 || value[LANE_W-1:0] != '0;
  endfunction

  // Units of the busier engine, ceil(units / ENGINES)
  function automatic logic [DIM_W-1:0] engine_share(input logic [DIM_W-1:0] units);
    return (units >> ENGINE_W) + DIM_W'(units[ENGINE_W-1:0] != '0);
  endfunction

  // Stage 1: decode and single-field checks
  assign desc = launch_desc;
  assign is_lstm = desc.ltype == LT_LSTM;
  assign is_plstm = desc.ltype == LT_PLSTM;
  assign is_gru = desc.ltype == LT_GRU;
  assign is_fc = desc.ltype == LT_FC;
  assign rec_width = is_plstm ? desc.proj : (is_fc ? '0 : desc.cells);
  assign out_width = is_plstm ? desc.proj : desc.cells;
  assign cell_recs = is_fc ? '0 : desc.cells;

  always_comb begin
    if (is_lstm || is_plstm) begin
      gate_rows = {desc.cells[ROW_W-3:0], 2'b00};
      gate_rows_bad = desc.cells > DIM_W'(MAX_CELLS_LSTM);
    end else if (is_gru) begin
      gate_rows = desc.cells[ROW_W-1:0] + {desc.cells[ROW_W-2:0], 1'b0};
      gate_rows_bad = desc.cells > DIM_W'(MAX_CELLS_GRU);
    end else begin
      gate_rows = desc.cells[ROW_W-1:0];
      gate_rows_bad = desc.cells > DIM_W'(MAX_ROWS);
    end
  end

  // Shifts used by the layer type
  always_comb begin
    case (desc.ltype)
      LT_LSTM, LT_PLSTM: gate_rq_used = '1;
      LT_GRU: gate_rq_used = GATE_RQS_LSTM'((1 << GATE_RQS_GRU) - 1);
      default: gate_rq_used = GATE_RQS_LSTM'(1);
    endcase
    out_rq_used = !is_fc || desc.fc_act == FA_SIGMOID || desc.fc_act == FA_TANH;
    for (int i = 0; i < GATE_RQS_LSTM; i++) begin
      gate_shift_bad[i] = desc.gate_rq[i].shift > SHIFT_W'(SHIFT_MAX);
    end
  end

  always_comb begin
    bad.type_bits = desc.reserved_type != '0;
    bad.in_width = launch_layer == '0 && not_lanes(desc.in_width);
    bad.cells = desc.cells == '0 || gate_rows_bad || (is_plstm && desc.cells > DIM_W'(MAX_COLS));
    bad.proj = is_plstm ? (desc.proj == '0 || desc.proj > DIM_W'(MAX_ROWS)) : desc.proj != '0;
    bad.k_x = desc.k_x[LANE_W-1:0] != '0 || desc.k_x > desc.in_width;
    bad.k_h = desc.k_h[LANE_W-1:0] != '0 || desc.k_h > rec_width ||
        (desc.k_x == '0 && desc.k_h == '0);
    bad.k_p = is_plstm ? (not_lanes(desc.k_p) || desc.k_p > desc.cells) : desc.k_p != '0;
    bad.chain = launch_layer != '0 && desc.in_width != ctx_prev_width[launch_ctx];
    bad.gate_wptr = bad_pointer(desc.gate_wptr);
    bad.gate_bptr = bad_pointer(desc.gate_bptr);
    bad.proj_wptr = is_plstm && bad_pointer(desc.proj_wptr);
    bad.proj_bptr = is_plstm && bad_pointer(desc.proj_bptr);
    bad.shift = (gate_shift_bad & gate_rq_used) != '0 ||
        (out_rq_used && desc.out_rq.shift > SHIFT_W'(SHIFT_MAX)) ||
        (is_plstm && desc.proj_rq.shift > SHIFT_W'(SHIFT_MAX));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= launch_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_tag <= '{ctx: launch_ctx, layer: launch_layer, last: launch_last};
    s1_err <= launch_err;
    s1_bad <= bad;
    s1_in_rec <= {1'b0, desc.in_width} + {1'b0, rec_width};
    s1_k_gate <= desc.k_x + desc.k_h;
    s1_cell_recs <= cell_recs;
    s1_gate_share <= ROW_W'(engine_share(desc.cells));
    s1_proj_share <= ROW_W'(engine_share(desc.proj));
    s1_fields.ltype <= desc.ltype;
    s1_fields.gate_fmt <= desc.gate_fmt;
    s1_fields.proj_fmt <= desc.proj_fmt;
    s1_fields.fc_act <= desc.fc_act;
    s1_fields.in_width <= desc.in_width;
    s1_fields.rec_width <= rec_width;
    s1_fields.out_width <= out_width;
    s1_fields.cells <= desc.cells;
    s1_fields.proj <= desc.proj;
    s1_fields.gate_rows <= gate_rows;
    s1_fields.k_x <= desc.k_x;
    s1_fields.k_h <= desc.k_h;
    s1_fields.k_p <= desc.k_p;
    s1_fields.gate_wptr <= desc.gate_wptr[AXI_ADDR_W-1:0];
    s1_fields.gate_bptr <= desc.gate_bptr[AXI_ADDR_W-1:0];
    s1_fields.proj_wptr <= desc.proj_wptr[AXI_ADDR_W-1:0];
    s1_fields.proj_bptr <= desc.proj_bptr[AXI_ADDR_W-1:0];
    s1_fields.gate_rq <= desc.gate_rq;
    s1_fields.proj_rq <= desc.proj_rq;
    s1_fields.out_rq <= desc.out_rq;
    s1_fields.is_last <= launch_last;
  end

  // Stage 2: first failing field and sums of widths
  always_comb begin
    if (s1_bad.type_bits) begin
      field = FLD_TYPE;
    end else if (s1_bad.in_width) begin
      field = FLD_IN_WIDTH;
    end else if (s1_bad.cells) begin
      field = FLD_CELLS;
    end else if (s1_bad.proj) begin
      field = FLD_PROJ;
    end else if (s1_in_rec > (DIM_W + 1)'(MAX_COLS)) begin
      field = FLD_IN_WIDTH;
    end else if (s1_bad.k_x) begin
      field = FLD_KX;
    end else if (s1_bad.k_h) begin
      field = FLD_KH;
    end else if (s1_bad.k_p) begin
      field = FLD_KP;
    end else if (s1_bad.chain) begin
      field = FLD_CHAIN;
    end else if (s1_bad.gate_wptr) begin
      field = FLD_GATE_WPTR;
    end else if (s1_bad.gate_bptr) begin
      field = FLD_GATE_BPTR;
    end else if (s1_bad.proj_wptr) begin
      field = FLD_PROJ_WPTR;
    end else if (s1_bad.proj_bptr) begin
      field = FLD_PROJ_BPTR;
    end else if (s1_bad.shift) begin
      field = FLD_SHIFT;
    end else begin
      field = FLD_NONE;
    end

    if (s1_err != DE_OK) begin
      status = err_status(s1_err);
    end else if (field != FLD_NONE) begin
      status = ST_DESC;
    end else begin
      status = ST_OK;
    end
  end

  // Descriptor fields to the table. The write enable settles late in the cycle, so the
  // scheduler's read is refused in every cycle with a layer in this stage.
  assign fields_write_busy  = s1_valid;
  assign fields_write_valid = s1_valid && status == ST_OK && !ctx_failed[s1_tag.ctx];
  assign fields_write_addr  = {ctx_jslot[s1_tag.ctx], s1_tag.layer};
  assign fields_write_data  = s1_fields;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    s2_write <= status == ST_OK && !ctx_failed[s1_tag.ctx];
    s2_gate_fmt <= s1_fields.gate_fmt;
    s2_proj_fmt <= s1_fields.proj_fmt;
    s2_rec_width <= s1_fields.rec_width;
    s2_gate_rows <= s1_fields.gate_rows;
    s2_k_proj <= s1_fields.k_p[KSUM_W-1:0];
    s2_k_gate <= s1_k_gate[KSUM_W-1:0];
    s2_kcount_gate <= kcount(s1_k_gate);
    if (s1_fields.ltype == LT_PLSTM) begin
      s2_kcount_proj <= kcount(s1_fields.k_p);
      s2_proj_rows <= s1_fields.proj[ROW_W-1:0];
      s2_proj_charge_rows <= s1_proj_share;
      s2_rows_sum <= {1'b0, s1_fields.gate_rows} + {1'b0, s1_fields.proj[ROW_W-1:0]};
    end else begin
      s2_kcount_proj <= '0;
      s2_proj_rows <= '0;
      s2_proj_charge_rows <= '0;
      s2_rows_sum <= {1'b0, s1_fields.gate_rows};
    end

    // The charge counts the gate rows of the busier engine's cells
    case (s1_fields.ltype)
      LT_LSTM, LT_PLSTM: s2_gate_charge_rows <= {s1_gate_share[ROW_W-3:0], 2'b00};
      LT_GRU: s2_gate_charge_rows <= s1_gate_share + {s1_gate_share[ROW_W-2:0], 1'b0};
      default: s2_gate_charge_rows <= s1_gate_share;
    endcase
    s2_io_sum <= {1'b0, s1_fields.in_width} + {1'b0, s1_fields.out_width};
    s2_rc_sum <= s1_fields.rec_width + {s1_cell_recs[STATE_SUM_W-2:0], 1'b0};
    s2_frame_cols <= ctx_frames[s1_tag.ctx] * s1_fields.out_width[ROW_W-1:0];
    s2_cell_recs <= s1_cell_recs;
  end


  // Stage 3: products and running sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_tag <= s2_tag;
    s3_write <= s2_write;
    s3_gate_fmt <= s2_gate_fmt;
    s3_proj_fmt <= s2_proj_fmt;
    s3_rec_width <= s2_rec_width;
    s3_wprod_gate <= s2_gate_rows * s2_k_gate;
    s3_wprod_proj <= s2_proj_rows * s2_k_proj;
    s3_charge_gate <= s2_gate_charge_rows * s2_kcount_gate;
    s3_charge_proj <= s2_proj_charge_rows * s2_kcount_proj;
    s3_state_off <= ctx_state_sum[s2_tag.ctx];
    s3_scratch_off <= ctx_scratch_sum[s2_tag.ctx];
    s3_iro_sum <= {2'b00, s2_io_sum} + {1'b0, s2_rec_width, 1'b0};
    s3_rows_sum <= s2_rows_sum;
    s3_cell_recs <= s2_cell_recs;
  end

  // Stage 4: weight bytes, charge, and the low parts of the h and output bases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_tag <= s3_tag;
    s4_write <= s3_write;
    s4_rec_width <= s3_rec_width;
    s4_charge <= CHARGE_W'(s3_charge_gate) + CHARGE_W'(s3_charge_proj);
    s4_h_high <= ctx_state[s3_tag.ctx][AXI_ADDR_W-1:ADDR_LOW_W];
    s4_h_low <= {1'b0, ctx_state[s3_tag.ctx][ADDR_LOW_W-1:0]} +
        ((ADDR_LOW_W + 1)'(s3_state_off) << BEAT_SHIFT);
    if (s3_tag.last) begin
      s4_out_high <= ctx_output[s3_tag.ctx][AXI_ADDR_W-1:ADDR_LOW_W];
      s4_out_low  <= {1'b0, ctx_output[s3_tag.ctx][ADDR_LOW_W-1:0]};
    end else begin
      s4_out_high <= ctx_scratch[s3_tag.ctx][AXI_ADDR_W-1:ADDR_LOW_W];
      s4_out_low <= {1'b0, ctx_scratch[s3_tag.ctx][ADDR_LOW_W-1:0]} +
          ((ADDR_LOW_W + 1)'(s3_scratch_off) << BEAT_SHIFT);
    end
    s4_wbytes_gate <= weight_bytes(s3_wprod_gate, s3_gate_fmt);
    s4_wbytes_proj <= weight_bytes(s3_wprod_proj, s3_proj_fmt);
    s4_io_bytes <= (STEP_BYTES_W'(s3_iro_sum) << BEAT_SHIFT) +
        (STEP_BYTES_W'(s3_cell_recs) << (BEAT_SHIFT + 2));
    s4_rows_sum <= s3_rows_sum;
  end

  // Carries into the high parts of the bases
  assign s4_h_base = {s4_h_high + ADDR_HIGH_W'(s4_h_low[ADDR_LOW_W]), s4_h_low[ADDR_LOW_W-1:0]};
  assign s4_out_base = {
    s4_out_high + ADDR_HIGH_W'(s4_out_low[ADDR_LOW_W]), s4_out_low[ADDR_LOW_W-1:0]
  };

  // Stage 5: h and output bases, low part of the c base, input base and partial byte sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_tag <= s4_tag;
    s5_write <= s4_write;
    s5_x_base <= ctx_prev_out[s4_tag.ctx];
    s5_out_base <= s4_out_base;
    s5_h_base <= s4_h_base;
    s5_charge <= s4_charge;
    s5_c_low <= {1'b0, s4_h_low[ADDR_LOW_W-1:0]} + ((ADDR_LOW_W + 1)'(s4_rec_width) << BEAT_SHIFT);
    s5_weight_bytes <= STEP_BYTES_W'(s4_wbytes_gate) + STEP_BYTES_W'(s4_wbytes_proj);
    s5_other_bytes <= (STEP_BYTES_W'(s4_rows_sum) << 3) + s4_io_bytes;
  end

  // Stage 6: step bytes and the sums to the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_write_valid <= 1'b0;
      end_valid <= 1'b0;
    end else begin
      sums_write_valid <= s5_valid && s5_write;
      end_valid <= s5_valid && s5_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    sums_write_addr <= {ctx_jslot[s5_tag.ctx], s5_tag.layer};
    sums_write_data.x_base <= s5_x_base;
    sums_write_data.out_base <= s5_out_base;
    sums_write_data.h_base <= s5_h_base;
    sums_write_data.c_base <= {
      s5_h_base[AXI_ADDR_W-1:ADDR_LOW_W] + ADDR_HIGH_W'(s5_c_low[ADDR_LOW_W]),
      s5_c_low[ADDR_LOW_W-1:0]
    };
    sums_write_data.charge <= s5_charge;
    sums_write_data.step_bytes <= s5_weight_bytes + s5_other_bytes;
    if (ctx_failed[s5_tag.ctx]) begin
      end_result <= ctx_fail[s5_tag.ctx];
    end else begin
      end_result <= '{ctx: s5_tag.ctx, status: ST_OK, field: FLD_NONE, layer: '0};
    end
  end

  // Per-context state: loaded with the job descriptor, advanced by each layer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_failed <= '0;
      ctx_state_sum <= '0;
      ctx_scratch_sum <= '0;
    end else begin
      if (s1_valid && status != ST_OK && !ctx_failed[s1_tag.ctx]) begin
        ctx_failed[s1_tag.ctx] <= 1'b1;
      end
      if (s2_valid) begin
        ctx_state_sum[s2_tag.ctx]   <= ctx_state_sum[s2_tag.ctx] + s2_rc_sum;
        ctx_scratch_sum[s2_tag.ctx] <= ctx_scratch_sum[s2_tag.ctx] + SCRATCH_SUM_W'(s2_frame_cols);
      end
      if (job_valid) begin
        ctx_failed[job_ctx] <= 1'b0;
        ctx_state_sum[job_ctx] <= '0;
        ctx_scratch_sum[job_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid && !ctx_failed[s1_tag.ctx]) begin
      ctx_fail[s1_tag.ctx].ctx <= s1_tag.ctx;
      ctx_fail[s1_tag.ctx].status <= status;
      ctx_fail[s1_tag.ctx].field <= (s1_err != DE_OK) ? FLD_NONE : field;
      ctx_fail[s1_tag.ctx].layer <= (s1_err != DE_OK) ? '0 : s1_tag.layer;
    end
    if (launch_valid) begin
      ctx_prev_width[launch_ctx] <= out_width;
    end
    if (s4_valid) begin
      ctx_prev_out[s4_tag.ctx] <= s4_out_base;
    end
    if (job_valid) begin
      ctx_frames[job_ctx] <= job_frames;
      ctx_output[job_ctx] <= job_output_ptr;
      ctx_state[job_ctx] <= job_state_ptr;
      ctx_scratch[job_ctx] <= job_scratch_ptr;
      ctx_prev_out[job_ctx] <= job_input_ptr;
    end
  end

endmodule
