// Job and model fetcher. A tenant with a posted entry, completion room and a free job
// slot is taken round robin into one of four contexts, which walks the job through its
// three dependent descriptor reads. Requests of all contexts share the one read client,
// and a FIFO of request owners routes the returning beats. A finished job goes to the
// scheduler, or waits per tenant while the other slot runs a job of the same stream group.
module bnp_job_fetch
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_ring_if.fetch ring,
    bnp_cfg_if.user cfg,
    bnp_ctrl_if.fetch ctrl,
    bnp_dma_rd_if.client desc_rd,
    bnp_job_if.fetch job,
    bnp_desc_if.owner desc
);
  localparam int SOURCES = CONTEXTS + TENANTS;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int ADDR_LOW_W = 24;

  typedef enum logic [3:0] {
    CS_IDLE,
    CS_ADDR,
    CS_REQ_JOB,
    CS_WAIT_JOB,
    CS_REQ_MODEL,
    CS_WAIT_MODEL,
    CS_REQ_LAYERS,
    CS_WAIT_LAYERS,
    CS_DONE,
    CS_READY,
    CS_START
  } ctx_state_e;

  // Contexts
  ctx_state_e [CONTEXTS-1:0] ctx_state;
  logic [CONTEXTS-1:0][TENANT_W-1:0] ctx_tenant;
  logic [CONTEXTS-1:0][SLOT_W-1:0] ctx_slot;
  logic [CONTEXTS-1:0][JSLOT_W-1:0] ctx_jslot;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_addr;
  logic [CONTEXTS-1:0] ctx_carry;
  logic [CONTEXTS-1:0][AXI_LEN_W-1:0] ctx_beats_m1;
  job_info_t [CONTEXTS-1:0] ctx_info;
  fetch_result_t [CONTEXTS-1:0] ctx_result;
  logic [CONTEXTS-1:0] ctx_idle;
  logic [CONTEXTS-1:0] ctx_hold;

  // Tenants and job slots
  logic [TENANTS-1:0][SLOTS-1:0] slot_busy;
  logic [TENANTS-1:0][SLOTS-1:0] group_valid;
  logic [TENANTS-1:0][SLOTS-1:0][GROUP_ID_W-1:0] slot_group;
  logic [TENANTS-1:0] fetching;
  logic [TENANTS-1:0] held_valid;
  logic [TENANTS-1:0] held_started;
  logic [TENANTS-1:0][SLOT_W-1:0] held_slot;
  job_info_t [TENANTS-1:0] held_info;

  // Pick and take
  logic [TENANTS-1:0] eligible;
  logic pick_any;
  logic [TENANT_W-1:0] pick_tenant;
  logic [SLOT_W-1:0] pick_slot;
  logic [CTX_W-1:0] free_ctx;
  logic take_now;
  logic take_valid;
  logic [TENANT_W-1:0] take_tenant;
  logic [ADDR_LOW_W:0] entry_low;

  // Descriptor read requests and beat routing
  logic [CONTEXTS-1:0] req_request;
  logic req_any;
  logic [CTX_W-1:0] req_ctx;
  logic req_load;
  logic req_valid;
  dma_req_t req;
  route_t req_route;
  route_t [CONTEXTS-1:0] route_fifo;
  logic [CTX_W:0] route_wr;
  logic [CTX_W:0] route_rd;
  route_t route_head;

  // Results of the beat pipeline
  logic job_valid;
  fetch_result_t job_result;
  fetch_job_t job_fields;
  logic model_valid;
  fetch_result_t model_result;
  logic [LAYER_CNT_W-1:0] model_layers;
  logic launch_valid;
  logic [CTX_W-1:0] launch_ctx;
  logic [LAYER_W-1:0] launch_layer;
  logic launch_last;
  dma_err_e launch_err;
  layer_desc_t launch_desc;
  logic fields_write_busy;
  logic fields_write_valid;
  logic [TABLE_ADDR_W-1:0] fields_write_addr;
  layer_fields_t fields_write_data;
  logic sums_write_valid;
  logic [TABLE_ADDR_W-1:0] sums_write_addr;
  layer_sums_t sums_write_data;
  logic end_valid;
  fetch_result_t end_result;

  logic advance_valid;
  logic [TENANT_W-1:0] advance_tenant;

  // Hand-over to the scheduler
  logic [SOURCES-1:0] start_request;
  logic start_any;
  logic [SOURCE_W-1:0] start_pick;
  logic [TENANT_W-1:0] start_pick_held;
  logic [CTX_W-1:0] start_pick_ctx;
  logic start_load;
  logic start_done;
  logic start_valid;
  logic [SOURCE_W-1:0] start_source;
  logic [TENANT_W-1:0] start_tenant;
  logic [SLOT_W-1:0] start_slot;
  job_info_t start_info;
  status_e start_status;
  field_e start_field;
  logic [LAYER_W-1:0] start_layer;

  // Tenant pick
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      eligible[t] = ring.pending[t] && ring.cpl_room[t] && cfg.enable[t] && !ctrl.hold[t] &&
          !fetching[t] && !held_valid[t] && !(&slot_busy[t]);
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_idle[c] = ctx_state[c] == CS_IDLE;
    end
    free_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_idle[c]) free_ctx = CTX_W'(c);
    end
  end

  bnp_fetch_arb #(
      .N(TENANTS)
  ) u_tenant_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (take_now),
      .grant_valid(pick_any),
      .grant      (pick_tenant)
  );

  assign take_now  = pick_any && (ctx_idle != '0);
  assign pick_slot = slot_busy[pick_tenant][0] ? SLOT_W'(1) : SLOT_W'(0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= take_now;
    end
  end

  always_ff @(posedge clk) begin
    take_tenant <= pick_tenant;
  end

  // The entry address is latched once, so a doorbell during the fetch changes nothing.
  // Context addresses keep a carry into the high part, which is added at request time.
  assign entry_low = {1'b0, ring.base[take_tenant][ADDR_LOW_W-1:0]} +
      ((ADDR_LOW_W + 1)'(ring.head[take_tenant]) << BEAT_SHIFT);

  assign ring.take_valid = take_valid;
  assign ring.take_tenant = take_tenant;
  assign ring.advance_valid = advance_valid;
  assign ring.advance_tenant = advance_tenant;

  // Request arbitration over contexts
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      req_request[c] = ctx_state[c] == CS_REQ_JOB || ctx_state[c] == CS_REQ_MODEL ||
          ctx_state[c] == CS_REQ_LAYERS;
    end
  end

  bnp_fetch_arb #(
      .N(CONTEXTS)
  ) u_request_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (req_request),
      .advance    (req_load),
      .grant_valid(req_any),
      .grant      (req_ctx)
  );

  assign req_load = req_any && (!req_valid || desc_rd.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (req_load) begin
      req_valid <= 1'b1;
    end else if (desc_rd.req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req.addr <= {
        ctx_addr[req_ctx][AXI_ADDR_W-1:ADDR_LOW_W] + (AXI_ADDR_W - ADDR_LOW_W)'(ctx_carry[req_ctx]),
        ctx_addr[req_ctx][ADDR_LOW_W-1:0]
      };
      req.beats_m1 <= ctx_beats_m1[req_ctx];
      req.tenant <= ctx_tenant[req_ctx];
      req.slot <= ctx_slot[req_ctx];
      req.slot_valid <= 1'b1;
      req_route.ctx <= req_ctx;
      case (ctx_state[req_ctx])
        CS_REQ_JOB: req_route.kind <= RD_JOB;
        CS_REQ_MODEL: req_route.kind <= RD_MODEL;
        default: req_route.kind <= RD_LAYERS;
      endcase
    end
  end

  assign desc_rd.req_valid = req_valid;
  assign desc_rd.req = req;

  // Owners of outstanding reads; a context has at most one, so the FIFO never fills
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_wr <= '0;
      route_rd <= '0;
    end else begin
      if (req_valid && desc_rd.req_ready) begin
        route_wr <= route_wr + 1'b1;
      end
      if (desc_rd.beat_valid && desc_rd.beat_last) begin
        route_rd <= route_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && desc_rd.req_ready) begin
      route_fifo[route_wr[CTX_W-1:0]] <= req_route;
    end
  end

  assign route_head = route_fifo[route_rd[CTX_W-1:0]];

  // Beat checks, layer pipeline and table
  bnp_fetch_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (desc_rd.beat_valid),
      .beat_data   (desc_rd.beat_data),
      .beat_last   (desc_rd.beat_last),
      .beat_err    (desc_rd.beat_err),
      .beat_route  (route_head),
      .job_valid   (job_valid),
      .job_result  (job_result),
      .job_fields  (job_fields),
      .model_valid (model_valid),
      .model_result(model_result),
      .model_layers(model_layers),
      .launch_valid(launch_valid),
      .launch_ctx  (launch_ctx),
      .launch_layer(launch_layer),
      .launch_last (launch_last),
      .launch_err  (launch_err),
      .launch_desc (launch_desc)
  );

  bnp_fetch_layer u_layer (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ctx           (job_result.ctx),
      .job_frames        (job_fields.frames),
      .job_input_ptr     (job_fields.input_ptr),
      .job_output_ptr    (job_fields.output_ptr),
      .job_state_ptr     (job_fields.state_ptr),
      .job_scratch_ptr   (job_fields.scratch_ptr),
      .launch_valid      (launch_valid),
      .launch_ctx        (launch_ctx),
      .launch_layer      (launch_layer),
      .launch_last       (launch_last),
      .launch_err        (launch_err),
      .launch_desc       (launch_desc),
      .ctx_jslot         (ctx_jslot),
      .fields_write_busy (fields_write_busy),
      .fields_write_valid(fields_write_valid),
      .fields_write_addr (fields_write_addr),
      .fields_write_data (fields_write_data),
      .sums_write_valid  (sums_write_valid),
      .sums_write_addr   (sums_write_addr),
      .sums_write_data   (sums_write_data),
      .end_valid         (end_valid),
      .end_result        (end_result)
  );

  bnp_fetch_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .fields_write_busy (fields_write_busy),
      .fields_write_valid(fields_write_valid),
      .fields_write_addr (fields_write_addr),
      .fields_write_data (fields_write_data),
      .sums_write_valid  (sums_write_valid),
      .sums_write_addr   (sums_write_addr),
      .sums_write_data   (sums_write_data),
      .desc              (desc)
  );

  // The head moves once the job descriptor beat is in, whatever it held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_valid <= 1'b0;
    end else begin
      advance_valid <= job_valid;
    end
  end

  always_ff @(posedge clk) begin
    advance_tenant <= ctx_tenant[job_result.ctx];
  end

  // Stream-group collision with the tenant's other slot
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_hold[c] = ctx_result[c].status == ST_OK &&
          slot_busy[ctx_tenant[c]][~ctx_slot[c]] &&
          group_valid[ctx_tenant[c]][~ctx_slot[c]] &&
          slot_group[ctx_tenant[c]][~ctx_slot[c]] == ctx_info[c].stream_group;
      ctx_jslot[c] = job_slot(ctx_tenant[c], ctx_slot[c]);
    end
  end

  // Context state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_state <= {CONTEXTS{CS_IDLE}};
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        case (ctx_state[c])
          CS_IDLE: begin
            if (take_now && free_ctx == CTX_W'(c)) ctx_state[c] <= CS_ADDR;
          end
          CS_ADDR: ctx_state[c] <= CS_REQ_JOB;
          CS_REQ_JOB: begin
            if (req_load && req_ctx == CTX_W'(c)) ctx_state[c] <= CS_WAIT_JOB;
          end
          CS_WAIT_JOB: begin
            if (job_valid && job_result.ctx == CTX_W'(c)) begin
              ctx_state[c] <= (job_result.status == ST_OK) ? CS_REQ_MODEL : CS_DONE;
            end
          end
          CS_REQ_MODEL: begin
            if (req_load && req_ctx == CTX_W'(c)) ctx_state[c] <= CS_WAIT_MODEL;
          end
          CS_WAIT_MODEL: begin
            if (model_valid && model_result.ctx == CTX_W'(c)) begin
              ctx_state[c] <= (model_result.status == ST_OK) ? CS_REQ_LAYERS : CS_DONE;
            end
          end
          CS_REQ_LAYERS: begin
            if (req_load && req_ctx == CTX_W'(c)) ctx_state[c] <= CS_WAIT_LAYERS;
          end
          CS_WAIT_LAYERS: begin
            if (end_valid && end_result.ctx == CTX_W'(c)) ctx_state[c] <= CS_DONE;
          end
          CS_DONE: ctx_state[c] <= ctx_hold[c] ? CS_IDLE : CS_READY;
          CS_READY: begin
            if (start_load && start_pick == SOURCE_W'(c)) ctx_state[c] <= CS_START;
          end
          CS_START: begin
            if (start_done && start_source == SOURCE_W'(c)) ctx_state[c] <= CS_IDLE;
          end
          // Unreachable, because reset and every arm load one of the eleven named states
          // verilator coverage_off
          default: ctx_state[c] <= CS_IDLE;
          // verilator coverage_on
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (take_now && free_ctx == CTX_W'(c)) begin
        ctx_tenant[c] <= pick_tenant;
        ctx_slot[c]   <= pick_slot;
      end
      if (ctx_state[c] == CS_ADDR) begin
        ctx_addr[c] <= {ring.base[take_tenant][AXI_ADDR_W-1:ADDR_LOW_W], entry_low[ADDR_LOW_W-1:0]};
        ctx_carry[c] <= entry_low[ADDR_LOW_W];
        ctx_beats_m1[c] <= '0;
      end
      if (job_valid && job_result.ctx == CTX_W'(c)) begin
        ctx_addr[c] <= job_fields.model_ptr;
        ctx_carry[c] <= 1'b0;
        ctx_beats_m1[c] <= '0;
        ctx_result[c] <= job_result;
        ctx_info[c].job_id <= job_fields.job_id;
        ctx_info[c].stream_group <= job_fields.stream_group;
        ctx_info[c].frames <= job_fields.frames;
        ctx_info[c].layers <= '0;
        ctx_info[c].active_mask <= job_fields.active_mask;
        ctx_info[c].reset_mask <= job_fields.reset_mask;
      end
      if (model_valid && model_result.ctx == CTX_W'(c)) begin
        {ctx_carry[c], ctx_addr[c][ADDR_LOW_W-1:0]} <= {1'b0, ctx_addr[c][ADDR_LOW_W-1:0]} +
            (ADDR_LOW_W + 1)'(MODEL_HDR_BYTES);
        ctx_beats_m1[c] <= AXI_LEN_W'({model_layers, 1'b0} - 1'b1);
        ctx_result[c] <= model_result;
        ctx_info[c].layers <= model_layers;
      end
      if (end_valid && end_result.ctx == CTX_W'(c)) begin
        ctx_result[c] <= end_result;
      end
    end
  end

  // Hand-over arbitration between finished contexts and released held jobs
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      start_request[c] = ctx_state[c] == CS_READY;
    end
    for (int t = 0; t < TENANTS; t++) begin
      start_request[CONTEXTS+t] = held_valid[t] && !held_started[t] && !slot_busy[t][~held_slot[t]];
    end
  end

  bnp_fetch_arb #(
      .N(SOURCES)
  ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (start_request),
      .advance    (start_load),
      .grant_valid(start_any),
      .grant      (start_pick)
  );

  assign start_done = start_valid && job.start_ready;
  assign start_load = start_any && (!start_valid || job.start_ready);
  assign start_pick_held = TENANT_W'(start_pick - SOURCE_W'(CONTEXTS));
  assign start_pick_ctx = start_pick[CTX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else if (start_load) begin
      start_valid <= 1'b1;
    end else if (job.start_ready) begin
      start_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load) begin
      start_source <= start_pick;
      if (start_pick < SOURCE_W'(CONTEXTS)) begin
        start_tenant <= ctx_tenant[start_pick_ctx];
        start_slot   <= ctx_slot[start_pick_ctx];
        start_info   <= ctx_info[start_pick_ctx];
        start_status <= ctx_result[start_pick_ctx].status;
        start_field  <= ctx_result[start_pick_ctx].field;
        start_layer  <= ctx_result[start_pick_ctx].layer;
      end else begin
        start_tenant <= start_pick_held;
        start_slot   <= held_slot[start_pick_held];
        start_info   <= held_info[start_pick_held];
        start_status <= ST_OK;
        start_field  <= FLD_NONE;
        start_layer  <= '0;
      end
    end
  end

  assign job.start_valid  = start_valid;
  assign job.start_tenant = start_tenant;
  assign job.start_slot   = start_slot;
  assign job.start_info   = start_info;
  assign job.start_status = start_status;
  assign job.start_field  = start_field;
  assign job.start_layer  = start_layer;

  // Slot, fetch and hold state per tenant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      group_valid <= '0;
      fetching <= '0;
      held_valid <= '0;
      held_started <= '0;
    end else begin
      if (take_now) begin
        fetching[pick_tenant] <= 1'b1;
        slot_busy[pick_tenant][pick_slot] <= 1'b1;
      end
      if (job.free_valid) begin
        slot_busy[job.free_tenant][job.free_slot]   <= 1'b0;
        group_valid[job.free_tenant][job.free_slot] <= 1'b0;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_state[c] == CS_DONE && ctx_hold[c]) begin
          held_valid[ctx_tenant[c]] <= 1'b1;
          fetching[ctx_tenant[c]]   <= 1'b0;
        end
      end
      if (start_load && start_pick >= SOURCE_W'(CONTEXTS)) begin
        held_started[start_pick_held] <= 1'b1;
      end
      if (start_done) begin
        if (start_source < SOURCE_W'(CONTEXTS)) begin
          fetching[start_tenant] <= 1'b0;
        end else begin
          held_valid[start_tenant]   <= 1'b0;
          held_started[start_tenant] <= 1'b0;
        end
        group_valid[start_tenant][start_slot] <= start_status == ST_OK;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_done) begin
      slot_group[start_tenant][start_slot] <= start_info.stream_group;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_state[c] == CS_DONE && ctx_hold[c]) begin
        held_slot[ctx_tenant[c]] <= ctx_slot[c];
        held_info[ctx_tenant[c]] <= ctx_info[c];
      end
    end
  end

  assign ctrl.fetch_idle = ~(fetching | held_valid);

endmodule
