// Completion ring writer. Records are numbered per tenant as they arrive, turned into
// one-beat writes of their 16-byte lane, and kept in a small queue that holds the
// request, data and response positions of several writes at once. Each write
// response, in order, posts one record back to the register block.
module bnp_host_cpl
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnp_cpl_if.sink      cpl,
    bnp_dma_wr_if.client cpl_wr,

    input logic [TENANTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] cring_base,
    input logic [TENANTS-1:0][RING_IDX_W-1:0] cring_size,
    input logic [TENANTS-1:0] clear_now,

    output logic [TENANTS-1:0] busy,
    output logic posted_valid,
    output logic [TENANT_W-1:0] posted_tenant,
    output logic posted_job_error,
    output logic posted_write_error
);
  localparam int DEPTH = 4;
  localparam int SLOT_INDEX_W = $clog2(DEPTH);
  localparam int PTR_W = SLOT_INDEX_W + 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int GRANULE_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int LANE_W_CPL = $clog2(BEAT_BYTES / CPL_BYTES);
  localparam int REC_W = 8 * CPL_BYTES;
  localparam int GRANULE_LOW_W = 16;

  typedef logic [RING_IDX_W-1:0] index_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [GRANULE_W-1:0] granule;
    logic [LANE_W_CPL-1:0] lane;
    cpl_rec_t rec;
  } entry_t;

  // Intake and record numbering
  index_t write_index[TENANTS];
  index_t index_now;
  index_t index_step;
  logic [COUNT_W-1:0] occupancy;
  logic accept;

  assign cpl.ready = rst_n && (occupancy < COUNT_W'(DEPTH));
  assign accept = cpl.valid && cpl.ready;
  assign index_now = write_index[cpl.tenant];
  assign index_step = index_now + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        write_index[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (clear_now[t]) begin
          write_index[t] <= '0;
        end else if (accept && cpl.tenant == TENANT_W'(t)) begin
          write_index[t] <= (index_step >= cring_size[t]) ? '0 : index_step;
        end
      end
    end
  end

  // Address stage, with the low part of the ring address added at intake
  logic stage_valid;
  logic [TENANT_W-1:0] stage_tenant;
  logic [LANE_W_CPL-1:0] stage_lane;
  cpl_rec_t stage_rec;
  logic [GRANULE_W-1:GRANULE_LOW_W] stage_high;
  logic [GRANULE_LOW_W:0] stage_low;
  entry_t stage_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_tenant <= cpl.tenant;
      stage_lane <= index_now[LANE_W_CPL-1:0];
      stage_rec <= cpl.rec;
      stage_high <= cring_base[cpl.tenant][AXI_ADDR_W-1:BEAT_SHIFT+GRANULE_LOW_W];
      stage_low <= {1'b0, cring_base[cpl.tenant][BEAT_SHIFT+GRANULE_LOW_W-1:BEAT_SHIFT]} +
          (GRANULE_LOW_W + 1)'(index_now[RING_IDX_W-1:LANE_W_CPL]);
    end
  end

  assign stage_entry = '{
          tenant: stage_tenant,
          granule: {
            stage_high + (GRANULE_W - GRANULE_LOW_W)'(stage_low[GRANULE_LOW_W]),
            stage_low[GRANULE_LOW_W-1:0]
          },
          lane: stage_lane,
          rec: stage_rec
      };

  // Write queue
  entry_t entries[DEPTH];
  logic [DEPTH-1:0] entry_valid;
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] req_ptr;
  logic [PTR_W-1:0] data_ptr;
  logic [PTR_W-1:0] resp_ptr;
  logic [TENANT_W-1:0] req_tenant;
  logic [GRANULE_W-1:0] req_granule;
  logic [LANE_W_CPL-1:0] data_lane;
  cpl_rec_t data_rec;
  logic [TENANT_W-1:0] resp_tenant;
  status_e resp_status;
  logic req_fire;
  logic data_fire;

  assign req_tenant = entries[req_ptr[SLOT_INDEX_W-1:0]].tenant;
  assign req_granule = entries[req_ptr[SLOT_INDEX_W-1:0]].granule;
  assign data_lane = entries[data_ptr[SLOT_INDEX_W-1:0]].lane;
  assign data_rec = entries[data_ptr[SLOT_INDEX_W-1:0]].rec;
  assign resp_tenant = entries[resp_ptr[SLOT_INDEX_W-1:0]].tenant;
  assign resp_status = entries[resp_ptr[SLOT_INDEX_W-1:0]].rec.status;

  assign cpl_wr.req_valid = (req_ptr != alloc_ptr);
  assign cpl_wr.req = '{
          addr: {req_granule, BEAT_SHIFT'(0)},
          beats_m1: '0,
          tenant: req_tenant,
          slot: '0,
          slot_valid: 1'b0
      };
  assign req_fire = cpl_wr.req_valid && cpl_wr.req_ready;

  // Data of a write follows its accepted request
  assign cpl_wr.data_valid = (data_ptr != req_ptr);
  assign cpl_wr.data = AXI_DATA_W'(data_rec) << (REC_W * data_lane);
  assign cpl_wr.strb = AXI_STRB_W'({CPL_BYTES{1'b1}}) << (CPL_BYTES * data_lane);
  assign cpl_wr.data_last = 1'b1;
  assign data_fire = cpl_wr.data_valid && cpl_wr.data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      req_ptr <= '0;
      data_ptr <= '0;
      resp_ptr <= '0;
      entry_valid <= '0;
      occupancy <= '0;
    end else begin
      if (stage_valid) begin
        alloc_ptr <= alloc_ptr + 1'b1;
        entry_valid[alloc_ptr[SLOT_INDEX_W-1:0]] <= 1'b1;
      end
      if (req_fire) begin
        req_ptr <= req_ptr + 1'b1;
      end
      if (data_fire) begin
        data_ptr <= data_ptr + 1'b1;
      end
      if (cpl_wr.resp_valid) begin
        resp_ptr <= resp_ptr + 1'b1;
        entry_valid[resp_ptr[SLOT_INDEX_W-1:0]] <= 1'b0;
      end
      occupancy <= occupancy + COUNT_W'(accept) - COUNT_W'(cpl_wr.resp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      entries[alloc_ptr[SLOT_INDEX_W-1:0]] <= stage_entry;
    end
  end

  // Posting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_valid <= 1'b0;
    end else begin
      posted_valid <= cpl_wr.resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_wr.resp_valid) begin
      posted_tenant <= resp_tenant;
      posted_job_error <= (resp_status != ST_OK);
      posted_write_error <= (cpl_wr.resp_err != DE_OK);
    end
  end

  // Tenants with a record anywhere inside the writer
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      busy[t] = (stage_valid && stage_tenant == TENANT_W'(t)) ||
          (posted_valid && posted_tenant == TENANT_W'(t));
      for (int e = 0; e < DEPTH; e++) begin
        busy[t] = busy[t] || (entry_valid[e] && entries[e].tenant == TENANT_W'(t));
      end
    end
  end

endmodule
