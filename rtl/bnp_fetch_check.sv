// Descriptor beat intake. Job descriptors and model headers are checked here in one
// stage. The first beat of a layer descriptor is kept, and the pair goes on to the layer
// pipeline in the cycle of the second beat, so a layer comes at most every other cycle.
module bnp_fetch_check
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic beat_valid,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic beat_last,
    input dma_err_e beat_err,
    input route_t beat_route,

    output logic job_valid,
    output fetch_result_t job_result,
    output fetch_job_t job_fields,

    output logic model_valid,
    output fetch_result_t model_result,
    output logic [LAYER_CNT_W-1:0] model_layers,

    output logic launch_valid,
    output logic [CTX_W-1:0] launch_ctx,
    output logic [LAYER_W-1:0] launch_layer,
    output logic launch_last,
    output dma_err_e launch_err,
    output layer_desc_t launch_desc
);
  localparam logic [MASK_W-1:0] STREAM_BITS = MASK_W'((65'd1 << STREAMS) - 65'd1);
  localparam int BEAT_INDEX_W = LAYER_W + 1;

  logic in_valid;
  logic [AXI_DATA_W-1:0] in_data;
  logic in_last;
  dma_err_e in_err;
  route_t in_route;
  logic [BEAT_INDEX_W-1:0] in_index;
  logic [BEAT_INDEX_W-1:0] beat_count;

  // Reserved and ignored fields of the records are never read
  /* verilator lint_off UNUSEDSIGNAL */
  job_desc_t job_desc;
  model_hdr_t model_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  field_e job_field;
  field_e model_field;

  logic [AXI_DATA_W-1:0] first_half;
  dma_err_e first_err;

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      beat_count <= '0;
    end else begin
      in_valid <= beat_valid;
      if (beat_valid) begin
        beat_count <= beat_last ? '0 : beat_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_data  <= beat_data;
    in_last  <= beat_last;
    in_err   <= beat_err;
    in_route <= beat_route;
    in_index <= beat_count;
  end

  // Job descriptor checks in table order
  assign job_desc = job_desc_t'(in_data);

  always_comb begin
    if (job_desc.frames == '0 || job_desc.frames > 8'(MAX_FRAMES)) begin
      job_field = FLD_FRAMES;
    end else if (job_desc.active_mask == '0 || (job_desc.active_mask & ~STREAM_BITS) != '0) begin
      job_field = FLD_ACTIVE;
    end else if ((job_desc.reset_mask & ~STREAM_BITS) != '0) begin
      job_field = FLD_RESET_MASK;
    end else if (bad_pointer(job_desc.model_ptr)) begin
      job_field = FLD_MODEL_PTR;
    end else if (bad_pointer(job_desc.input_ptr)) begin
      job_field = FLD_INPUT_PTR;
    end else if (bad_pointer(job_desc.output_ptr)) begin
      job_field = FLD_OUTPUT_PTR;
    end else if (bad_pointer(job_desc.state_ptr)) begin
      job_field = FLD_STATE_PTR;
    end else if (bad_pointer(job_desc.scratch_ptr)) begin
      job_field = FLD_SCRATCH_PTR;
    end else begin
      job_field = FLD_NONE;
    end
  end

  // Model header checks
  assign model_hdr = model_hdr_t'(in_data);

  always_comb begin
    if (model_hdr.magic != MODEL_MAGIC) begin
      model_field = FLD_MAGIC;
    end else if (model_hdr.layers == '0 || model_hdr.layers > 8'(MAX_LAYERS)) begin
      model_field = FLD_LAYERS;
    end else begin
      model_field = FLD_NONE;
    end
  end

  // Results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid   <= 1'b0;
      model_valid <= 1'b0;
    end else begin
      job_valid   <= in_valid && in_route.kind == RD_JOB;
      model_valid <= in_valid && in_route.kind == RD_MODEL;
    end
  end

  // A job descriptor that could not be read reports job_id zero
  always_ff @(posedge clk) begin
    job_result.ctx   <= in_route.ctx;
    job_result.layer <= '0;
    if (in_err != DE_OK) begin
      job_result.status <= err_status(in_err);
      job_result.field <= FLD_NONE;
      job_fields <= '0;
    end else begin
      job_result.status <= (job_field == FLD_NONE) ? ST_OK : ST_DESC;
      job_result.field <= job_field;
      job_fields.job_id <= job_desc.job_id;
      job_fields.stream_group <= job_desc.stream_group;
      job_fields.frames <= job_desc.frames[FRAME_CNT_W-1:0];
      job_fields.active_mask <= job_desc.active_mask[STREAMS-1:0];
      job_fields.reset_mask <= job_desc.reset_mask[STREAMS-1:0];
      job_fields.model_ptr <= job_desc.model_ptr[AXI_ADDR_W-1:0];
      job_fields.input_ptr <= job_desc.input_ptr[AXI_ADDR_W-1:0];
      job_fields.output_ptr <= job_desc.output_ptr[AXI_ADDR_W-1:0];
      job_fields.state_ptr <= job_desc.state_ptr[AXI_ADDR_W-1:0];
      job_fields.scratch_ptr <= job_desc.scratch_ptr[AXI_ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    model_result.ctx   <= in_route.ctx;
    model_result.layer <= '0;
    if (in_err != DE_OK) begin
      model_result.status <= err_status(in_err);
      model_result.field  <= FLD_NONE;
    end else begin
      model_result.status <= (model_field == FLD_NONE) ? ST_OK : ST_DESC;
      model_result.field  <= model_field;
    end
    model_layers <= model_hdr.layers[LAYER_CNT_W-1:0];
  end

  // Layer beat pairing
  always_ff @(posedge clk) begin
    if (in_valid && !in_index[0]) begin
      first_half <= in_data;
      first_err  <= in_err;
    end
  end

  assign launch_valid = in_valid && in_route.kind == RD_LAYERS && in_index[0];
  assign launch_ctx   = in_route.ctx;
  assign launch_layer = in_index[BEAT_INDEX_W-1:1];
  assign launch_last  = in_last;
  assign launch_err   = (first_err != DE_OK) ? first_err : in_err;
  assign launch_desc  = layer_desc_t'({in_data, first_half});

endmodule
