// Operand buffer. Two halves of LANES banks hold the [x;h] operands of a step or the
// m_t columns of a projected step, and every bank has one copy per engine, which that
// engine's array reads. The loader streams x_t and h_t-1 of the next step into both
// copies of a free half, and the two cell updates write m_t into the half the running
// step claimed. A half is released once every engine with work in the phase has ended it.
module bnp_opbuf
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_dma_rd_if.client op_rd,
    bnp_opread_if.buffer rd[ENGINES],
    bnp_mwr_if.sink mwr[ENGINES]
);

  localparam int HALVES = 2;
  localparam int QUEUE = 2;
  localparam int BANK_W = STREAMS * W8_W;
  localparam int RELEASE_DELAY = rd[0].OPREAD_LATENCY;

  // Up to 64 beats per request and 8 requests in flight cover 512 cycles of latency
  localparam int REQ_BEATS = 64;
  localparam int REQ_BEATS_W = $clog2(REQ_BEATS);
  localparam int REQS = 8;
  localparam int REQ_PTR_W = $clog2(REQS);
  localparam int REQ_CNT_W = REQ_PTR_W + 1;
  // A load behind the running step keeps one request in flight. A memory that serves
  // ready IDs in turn would give a wider prefetch the beats the running weights need.
  // Rows of fewer than ACT_CHUNKS groups wait on the activation drain and leave bus
  // time free, so behind such a step the load keeps one more request for every group
  // its longest rows fall short of ACT_CHUNKS.
  localparam int PREFETCH_REQS = 1;
  localparam int SHORT_W = $clog2(ACT_CHUNKS + 1);
  localparam int ADDR_LOW_W = 24;

  typedef struct packed {
    logic queue_slot;
    logic half;
    logic [COL_W-1:0] col;
    logic [REQ_BEATS_W-1:0] beats_m1;
    logic is_h;
    logic final_req;
  } load_req_t;

  // Command queue
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] job_slot;
    layer_type_e ltype;
    logic [DIM_W-1:0] in_width;
    logic [DIM_W-1:0] rec_width;
    logic [AXI_ADDR_W-1:0] x_addr;
    logic [AXI_ADDR_W-1:0] h_addr;
    logic [STREAMS-1:0] zero_mask;
    logic [REQ_CNT_W-1:0] prefetch_reqs;
  } slot_cmd_t;

  slot_cmd_t cmd_fields;
  slot_cmd_t [QUEUE-1:0] slot_cmd;
  logic [QUEUE-1:0] slot_valid;
  logic [QUEUE-1:0][TAG_W-1:0] slot_tag;
  logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant;
  logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot;
  layer_type_e slot_ltype[QUEUE];
  logic [QUEUE-1:0][DIM_W-1:0] slot_in_width;
  logic [QUEUE-1:0][DIM_W-1:0] slot_rec_width;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_x_addr;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr;
  logic [QUEUE-1:0][STREAMS-1:0] slot_zero_mask;
  logic [QUEUE-1:0][REQ_CNT_W-1:0] slot_prefetch_reqs;

  // Per-step progress
  logic [QUEUE-1:0] slot_started;
  logic [QUEUE-1:0] slot_loaded;
  logic [QUEUE-1:0] slot_xh_held;
  logic [QUEUE-1:0] slot_xh_half;
  logic [QUEUE-1:0] slot_claimed;
  logic [QUEUE-1:0] slot_m_held;
  logic [QUEUE-1:0] slot_m_half;
  logic [QUEUE-1:0][ENGINES-1:0] slot_m_done;
  logic [QUEUE-1:0][ENGINES-1:0] slot_gate_seen;
  logic [QUEUE-1:0][ENGINES-1:0] slot_proj_seen;
  logic [QUEUE-1:0] slot_gate_fin;
  logic [QUEUE-1:0] slot_proj_fin;
  logic [QUEUE-1:0][REQ_CNT_W-1:0] slot_pending;
  logic [QUEUE-1:0] slot_drop;
  logic [QUEUE-1:0] slot_finish;
  logic [QUEUE-1:0] slot_idle;
  logic [QUEUE-1:0] slot_error;
  status_e [QUEUE-1:0] slot_error_status;

  logic head;
  logic next;
  logic tail;

  // Loader
  logic loader_active;
  logic loader_slot;
  logic loader_half;
  logic loader_is_h;
  logic [AXI_ADDR_W-1:ADDR_LOW_W] loader_high;
  logic [ADDR_LOW_W-1:0] loader_low;
  logic loader_carry;
  logic [DIM_W-1:0] loader_left;
  logic [COL_W-1:0] loader_col;
  logic [DIM_W-1:0] loader_beats;
  logic loader_phase_end;
  logic loader_final;
  logic loader_issue;
  logic [REQ_CNT_W-1:0] req_limit;

  // Outstanding requests
  load_req_t req_fifo[REQS];
  logic [REQ_PTR_W-1:0] req_wr_ptr;
  logic [REQ_PTR_W-1:0] req_rd_ptr;
  logic [REQ_CNT_W-1:0] req_count;
  load_req_t req_head;
  logic [REQ_BEATS_W-1:0] beat_index;
  logic beat_pop;

  // Beat landing stage
  logic land_valid;
  logic land_slot;
  logic land_half;
  logic [COL_W-1:0] land_col;
  logic land_done;
  logic [BANK_W-1:0] land_data;
  logic [BANK_W-1:0] beat_bytes;
  logic [STREAMS-1:0] beat_zero;
  logic land_write;

  // m_t stage, per engine
  logic [ENGINES-1:0] mwr_valid;
  logic [ENGINES-1:0][TAG_W-1:0] mwr_tag;
  logic [ENGINES-1:0] mt_valid;
  logic [ENGINES-1:0] mt_slot;
  logic [ENGINES-1:0] mt_half;
  logic [ENGINES-1:0] mt_last;
  logic [ENGINES-1:0][COL_W-1:0] mt_col;
  logic [ENGINES-1:0][BANK_W-1:0] mt_data;
  logic [ENGINES-1:0] mt_accept;
  logic [ENGINES-1:0] mt_write;

  // Half allocation
  logic [HALVES-1:0] half_busy;
  logic claim_now;
  logic claim_half;
  logic [HALVES-1:0] half_open;
  logic start_head;
  logic start_next;
  logic start_now;
  logic start_slot;
  logic start_half;

  // Phase ends and release delay lines
  logic [ENGINES-1:0] gate_end_hit;
  logic [ENGINES-1:0] proj_end_hit;
  logic gate_all_end;
  logic proj_all_end;
  logic [RELEASE_DELAY-1:0] gate_release;
  logic [RELEASE_DELAY-1:0] proj_release;
  logic [DIM_W-1:0] push_gate_units;
  logic [DIM_W-1:0] push_proj_units;
  logic [ENGINES-1:0] push_gate_idle;
  logic [ENGINES-1:0] push_proj_idle;
  logic [K_W:0] push_gate_groups;
  logic [K_W:0] push_proj_groups;
  logic [K_W:0] push_row_groups;
  logic [SHORT_W-1:0] push_short_groups;
  logic [REQ_CNT_W:0] push_wide_reqs;
  logic [REQ_CNT_W-1:0] push_prefetch_reqs;

  // Array side, per engine
  logic [ENGINES-1:0] rd_valid;
  logic [ENGINES-1:0] rd_half;
  logic [ENGINES-1:0][LANES-1:0][OFFSET_W-1:0] rd_offset;
  logic [ENGINES-1:0] gate_ready;
  logic [ENGINES-1:0] proj_ready;

  // Done and kill
  logic done_now;
  logic [QUEUE-1:0] unused_kill_hit;
  logic push;

  // Bank ports. Writes go to every copy of a bank, reads come from the engine's own copy.
  logic [HALVES-1:0][LANES-1:0] land_hit;
  logic [HALVES-1:0][LANES-1:0][ENGINES-1:0] mt_hit;
  logic [HALVES-1:0][LANES-1:0] bank_we;
  logic [HALVES-1:0][LANES-1:0][OFFSET_W-1:0] write_addr;
  logic [HALVES-1:0][LANES-1:0][BANK_W-1:0] write_data;
  logic [HALVES-1:0][ENGINES-1:0][LANES-1:0] read_hit;
  logic [HALVES-1:0][ENGINES-1:0][LANES-1:0] bank_en;
  logic [HALVES-1:0][ENGINES-1:0][LANES-1:0][OFFSET_W-1:0] bank_addr;
  logic [HALVES-1:0][ENGINES-1:0][LANES-1:0][BANK_W-1:0] bank_rdata;
  logic [ENGINES-1:0] read_half_q;
  logic [ENGINES-1:0][LANES-1:0][BANK_W-1:0] read_data_q;

  assign next = ~head;

  for (genvar s = 0; s < QUEUE; s++) begin : g_slot_cmd
    assign slot_tenant[s] = slot_cmd[s].tenant;
    assign slot_job_slot[s] = slot_cmd[s].job_slot;
    assign slot_ltype[s] = slot_cmd[s].ltype;
    assign slot_in_width[s] = slot_cmd[s].in_width;
    assign slot_rec_width[s] = slot_cmd[s].rec_width;
    assign slot_x_addr[s] = slot_cmd[s].x_addr;
    assign slot_h_addr[s] = slot_cmd[s].h_addr;
    assign slot_zero_mask[s] = slot_cmd[s].zero_mask;
    assign slot_prefetch_reqs[s] = slot_cmd[s].prefetch_reqs;
  end

  // Halves in use
  always_comb begin
    half_busy = '0;
    for (int s = 0; s < QUEUE; s++) begin
      if (slot_valid[s] && slot_xh_held[s]) begin
        half_busy[slot_xh_half[s]] = 1'b1;
      end
      if (slot_valid[s] && slot_m_held[s]) begin
        half_busy[slot_m_half[s]] = 1'b1;
      end
    end
  end

  // Projected step claims m_t half when it becomes the running step
  assign claim_now = slot_valid[head] && (slot_ltype[head] == LT_PLSTM) && !slot_claimed[head] &&
                     !slot_drop[head];
  assign claim_half = slot_xh_held[head] ? ~slot_xh_half[head] : half_busy[0];

  always_comb begin
    half_open = ~half_busy;
    if (claim_now) begin
      half_open[claim_half] = 1'b0;
    end
  end

  // Loader start, in queue order
  assign start_head = slot_valid[head] && !slot_started[head] && !slot_drop[head];
  assign start_next = slot_valid[next] && !slot_started[next] && !slot_drop[next] && !start_head;
  assign start_slot = start_head ? head : next;
  assign start_half = !half_open[0];
  assign start_now = !loader_active && (start_head || start_next) && (half_open != '0);

  // Request sizing
  assign loader_beats = (loader_left > DIM_W'(REQ_BEATS)) ? DIM_W'(REQ_BEATS) : loader_left;
  assign loader_phase_end = (loader_left == loader_beats);
  assign loader_final = loader_phase_end && (loader_is_h || (slot_rec_width[loader_slot] == '0));

  assign req_limit = ((loader_slot != head) && !slot_drop[head]) ? slot_prefetch_reqs[head] :
      REQ_CNT_W'(REQS);
  // A carry out of the low address part takes one cycle without a request
  assign op_rd.req_valid = loader_active && !loader_carry && (req_count < req_limit);
  assign op_rd.req.addr = {loader_high, loader_low};
  assign op_rd.req.beats_m1 = AXI_LEN_W'(loader_beats - 1'b1);
  assign op_rd.req.tenant = slot_tenant[loader_slot];
  assign op_rd.req.slot = slot_job_slot[loader_slot];
  assign op_rd.req.slot_valid = 1'b1;
  assign loader_issue = op_rd.req_valid && op_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loader_active <= 1'b0;
      loader_slot <= 1'b0;
      loader_half <= 1'b0;
      loader_is_h <= 1'b0;
      loader_high <= '0;
      loader_low <= '0;
      loader_carry <= 1'b0;
      loader_left <= '0;
      loader_col <= '0;
    end else if (start_now) begin
      loader_active <= 1'b1;
      loader_slot <= start_slot;
      loader_half <= start_half;
      loader_is_h <= 1'b0;
      {loader_high, loader_low} <= slot_x_addr[start_slot];
      loader_carry <= 1'b0;
      loader_left <= slot_in_width[start_slot];
      loader_col <= '0;
    end else if (loader_carry) begin
      loader_high  <= loader_high + 1'b1;
      loader_carry <= 1'b0;
    end else if (loader_issue) begin
      loader_col <= loader_col + COL_W'(loader_beats);
      if (loader_final || slot_drop[loader_slot]) begin
        loader_active <= 1'b0;
      end else if (loader_phase_end) begin
        loader_is_h <= 1'b1;
        {loader_high, loader_low} <= slot_h_addr[loader_slot];
        loader_left <= slot_rec_width[loader_slot];
      end else begin
        {loader_carry, loader_low} <= {1'b0, loader_low} +
            ((ADDR_LOW_W + 1)'(loader_beats) << BEAT_SHIFT);
        loader_left <= loader_left - loader_beats;
      end
    end
  end

  // Outstanding request queue
  assign req_head = req_fifo[req_rd_ptr];
  assign beat_pop = op_rd.beat_valid && op_rd.beat_last;

  always_ff @(posedge clk) begin
    if (loader_issue) begin
      req_fifo[req_wr_ptr] <= '{
          queue_slot: loader_slot,
          half: loader_half,
          col: loader_col,
          beats_m1: REQ_BEATS_W'(loader_beats - 1'b1),
          is_h: loader_is_h,
          final_req: loader_final
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wr_ptr <= '0;
      req_rd_ptr <= '0;
      req_count  <= '0;
      beat_index <= '0;
    end else begin
      if (loader_issue) begin
        req_wr_ptr <= req_wr_ptr + 1'b1;
      end
      if (beat_pop) begin
        req_rd_ptr <= req_rd_ptr + 1'b1;
      end
      req_count <= req_count + REQ_CNT_W'(loader_issue) - REQ_CNT_W'(beat_pop);
      if (beat_pop) begin
        beat_index <= '0;
      end else if (op_rd.beat_valid) begin
        beat_index <= beat_index + 1'b1;
      end
    end
  end

  // Beat landing: zero h bytes of reset streams, then write one bank
  assign beat_zero = req_head.is_h ? slot_zero_mask[req_head.queue_slot] : '0;
  for (genvar s = 0; s < STREAMS; s++) begin : g_zero
    assign beat_bytes[s*W8_W+:W8_W] = beat_zero[s] ? '0 : op_rd.beat_data[s*W8_W+:W8_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= op_rd.beat_valid && (op_rd.beat_err == DE_OK) &&
                    !slot_drop[req_head.queue_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (op_rd.beat_valid) begin
      land_slot <= req_head.queue_slot;
      land_half <= req_head.half;
      land_col  <= req_head.col + COL_W'(beat_index);
      land_done <= req_head.final_req && op_rd.beat_last;
      land_data <= beat_bytes;
    end
  end

  assign land_write = land_valid && !slot_drop[land_slot];

  // Array ports and m_t writers of the engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign rd_valid[e] = rd[e].rd_valid;
    assign rd_half[e] = rd[e].rd_half;
    assign rd_offset[e] = rd[e].rd_offset;
    assign gate_end_hit[e] = rd[e].gate_end && slot_valid[head] &&
                             (rd[e].end_tag == slot_tag[head]);
    assign proj_end_hit[e] = rd[e].proj_end && slot_valid[head] &&
                             (rd[e].end_tag == slot_tag[head]);

    assign rd[e].gate_ready = gate_ready[e];
    assign rd[e].gate_tag = slot_tag[head];
    assign rd[e].gate_half = slot_xh_half[head];
    assign rd[e].proj_ready = proj_ready[e];
    assign rd[e].proj_tag = slot_tag[head];
    assign rd[e].proj_half = slot_m_half[head];
    assign rd[e].rd_data = read_data_q[e];

    // m_t writes of the running step
    assign mwr_valid[e] = mwr[e].valid;
    assign mwr_tag[e] = mwr[e].tag;
    assign mt_accept[e] = mwr_valid[e] && slot_valid[head] && slot_m_held[head] &&
                          !slot_drop[head] && (mwr_tag[e] == slot_tag[head]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mt_valid[e] <= 1'b0;
      end else begin
        mt_valid[e] <= mt_accept[e];
      end
    end

    always_ff @(posedge clk) begin
      if (mwr_valid[e]) begin
        mt_slot[e] <= head;
        mt_half[e] <= slot_m_half[head];
        mt_last[e] <= mwr[e].last;
        mt_col[e]  <= mwr[e].col;
        mt_data[e] <= mwr[e].data;
      end
    end

    assign mt_write[e] = mt_valid[e] && !slot_drop[mt_slot[e]];
  end

  // A phase ends with the end pulse that completes the set of engines. An engine with no
  // unit in the phase counts as ended from the command. The half is released after the
  // last read has left the RAM.
  assign gate_all_end = (gate_end_hit != '0) && ((slot_gate_seen[head] | gate_end_hit) == '1) &&
                        (slot_gate_seen[head] != '1);
  assign proj_all_end = (proj_end_hit != '0) && ((slot_proj_seen[head] | proj_end_hit) == '1) &&
                        (slot_proj_seen[head] != '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_release <= '0;
      proj_release <= '0;
    end else begin
      gate_release <= {gate_release[RELEASE_DELAY-2:0], gate_all_end};
      proj_release <= {proj_release[RELEASE_DELAY-2:0], proj_all_end};
    end
  end

  // Done reports in command order from the head. A dropped step is reported once its
  // requests are back and its half releases have passed.
  always_comb begin
    for (int s = 0; s < QUEUE; s++) begin
      slot_finish[s] = slot_gate_fin[s] && ((slot_ltype[s] != LT_PLSTM) || slot_proj_fin[s]);
      slot_idle[s] = (slot_pending[s] == '0) && !(loader_active && (loader_slot == 1'(s))) &&
          !(land_valid && (land_slot == 1'(s))) && (gate_release == '0) && (proj_release == '0);
      slot_error[s] = op_rd.beat_valid && (op_rd.beat_err != DE_OK) &&
          (req_head.queue_slot == 1'(s));
      slot_error_status[s] = (op_rd.beat_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
    end
  end

  // Engines with no unit in a phase
  assign push_gate_units = phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_GATE);
  assign push_proj_units = phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_PROJ);

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      push_gate_idle[e] = !engine_has_units(push_gate_units, e);
      push_proj_idle[e] = !engine_has_units(push_proj_units, e);
    end
  end

  // Longest rows of the step in groups, as the charge counts them
  assign push_gate_groups = (K_W + 1)'(step.cmd.k_x) + (K_W + 1)'(step.cmd.k_h);
  assign push_proj_groups = (step.cmd.ltype == LT_PLSTM) ? (K_W + 1)'(step.cmd.k_p) : '0;
  assign push_row_groups = ((push_gate_groups > push_proj_groups) ? push_gate_groups :
      push_proj_groups) >> LANE_W;

  // Requests of a load behind this step, counting a row of no group as one group
  always_comb begin
    push_short_groups = '0;
    if (push_row_groups == '0) begin
      push_short_groups = SHORT_W'(ACT_CHUNKS - 1);
    end else if (push_row_groups < (K_W + 1)'(ACT_CHUNKS)) begin
      push_short_groups = SHORT_W'(ACT_CHUNKS) - push_row_groups[SHORT_W-1:0];
    end
    push_wide_reqs = (REQ_CNT_W + 1)'(PREFETCH_REQS) + (REQ_CNT_W + 1)'(push_short_groups);
    push_prefetch_reqs = (push_wide_reqs > (REQ_CNT_W + 1)'(REQS)) ? REQ_CNT_W'(REQS) :
        push_wide_reqs[REQ_CNT_W-1:0];
  end

  // Command fields, with no recurrent columns for an FC step
  always_comb begin
    cmd_fields = '{
        tenant: step.cmd.tenant,
        job_slot: step.cmd.slot,
        ltype: step.cmd.ltype,
        in_width: step.cmd.in_width,
        rec_width: (step.cmd.ltype == LT_FC) ? '0 : step.cmd.rec_width,
        x_addr: step.cmd.x_addr,
        h_addr: step.cmd.h_addr,
        zero_mask: step.cmd.zero_mask,
        prefetch_reqs: push_prefetch_reqs
    };
  end

  bnp_step_queue #(
      .payload_t(slot_cmd_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_fields),
      .finish(slot_finish),
      .idle(slot_idle),
      .error_valid(slot_error),
      .error_status(slot_error_status),
      .head(head),
      .push(push),
      .push_index(tail),
      .pop(done_now),
      .entry_valid(slot_valid),
      .entry_tag(slot_tag),
      .entry_payload(slot_cmd),
      .entry_drop(slot_drop),
      .kill_hit(unused_kill_hit)
  );

  // Per-step control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_started <= '0;
      slot_loaded <= '0;
      slot_xh_held <= '0;
      slot_xh_half <= '0;
      slot_claimed <= '0;
      slot_m_held <= '0;
      slot_m_half <= '0;
      slot_m_done <= '0;
      slot_gate_seen <= '0;
      slot_proj_seen <= '0;
      slot_gate_fin <= '0;
      slot_proj_fin <= '0;
      slot_pending <= '0;
    end else begin
      // Outstanding requests per step
      for (int s = 0; s < QUEUE; s++) begin
        slot_pending[s] <= slot_pending[s] +
            REQ_CNT_W'(loader_issue && (loader_slot == 1'(s))) -
            REQ_CNT_W'(beat_pop && (req_head.queue_slot == 1'(s)));
      end

      // Allocation
      if (start_now) begin
        slot_started[start_slot] <= 1'b1;
        slot_xh_held[start_slot] <= 1'b1;
        slot_xh_half[start_slot] <= start_half;
      end
      if (claim_now) begin
        slot_claimed[head] <= 1'b1;
        slot_m_held[head]  <= 1'b1;
        slot_m_half[head]  <= claim_half;
      end
      if (land_write && land_done) begin
        slot_loaded[land_slot] <= 1'b1;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (mt_write[e] && mt_last[e]) begin
          slot_m_done[mt_slot[e]][e] <= 1'b1;
        end
      end

      // Phase ends and releases
      slot_gate_seen[head] <= slot_gate_seen[head] | gate_end_hit;
      slot_proj_seen[head] <= slot_proj_seen[head] | proj_end_hit;
      if (gate_release[RELEASE_DELAY-1]) begin
        slot_xh_held[head]  <= 1'b0;
        slot_gate_fin[head] <= 1'b1;
      end
      if (proj_release[RELEASE_DELAY-1]) begin
        slot_m_held[head]   <= 1'b0;
        slot_proj_fin[head] <= 1'b1;
      end

      // Retire the head, then take the new command. A dropped step frees its halves only
      // here, at least a cycle after its kill, so a read issued with the kill has left the RAM.
      if (done_now) begin
        slot_xh_held[head] <= 1'b0;
        slot_m_held[head]  <= 1'b0;
      end
      if (push) begin
        slot_started[tail] <= 1'b0;
        slot_loaded[tail] <= 1'b0;
        slot_xh_held[tail] <= 1'b0;
        slot_claimed[tail] <= 1'b0;
        slot_m_held[tail] <= 1'b0;
        slot_m_done[tail] <= push_gate_idle;
        slot_gate_seen[tail] <= push_gate_idle;
        slot_proj_seen[tail] <= push_proj_idle;
        slot_gate_fin[tail] <= 1'b0;
        slot_proj_fin[tail] <= 1'b0;
      end
    end
  end

  // Running step as each array sees it. A ready stays up until that engine's end pulse,
  // or drops a cycle after a kill, because the array registers it.
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      gate_ready[e] = slot_valid[head] && slot_loaded[head] && !slot_drop[head] &&
                      !slot_gate_seen[head][e];
      proj_ready[e] = slot_valid[head] && slot_m_held[head] && (slot_m_done[head] == '1) &&
                      !slot_drop[head] && !slot_proj_seen[head][e];
    end
  end

  // Bank writes: a half is written by one source or read by the arrays, never both. The
  // m_t columns of a cycle fall into different banks, so a bank takes one of them.
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < LANES; b++) begin : g_bank
      assign land_hit[h][b] = land_write && (land_half == 1'(h)) &&
                              (land_col[LANE_W-1:0] == LANE_W'(b));
      for (genvar e = 0; e < ENGINES; e++) begin : g_mt
        assign mt_hit[h][b][e] = mt_write[e] && (mt_half[e] == 1'(h)) &&
                                 (mt_col[e][LANE_W-1:0] == LANE_W'(b));
      end
      assign bank_we[h][b] = land_hit[h][b] || (mt_hit[h][b] != '0);

      always_comb begin
        write_addr[h][b] = land_col[COL_W-1:LANE_W];
        write_data[h][b] = land_data;
        if (!land_hit[h][b]) begin
          for (int e = ENGINES - 1; e >= 0; e--) begin
            if (mt_hit[h][b][e]) begin
              write_addr[h][b] = mt_col[e][COL_W-1:LANE_W];
              write_data[h][b] = mt_data[e];
            end
          end
        end
      end

      // One copy per engine
      for (genvar e = 0; e < ENGINES; e++) begin : g_copy
        assign read_hit[h][e][b]  = rd_valid[e] && (rd_half[e] == 1'(h));
        assign bank_en[h][e][b]   = bank_we[h][b] || read_hit[h][e][b];
        assign bank_addr[h][e][b] = bank_we[h][b] ? write_addr[h][b] : rd_offset[e][b];

        bnp_ram_1p #(
            .WIDTH(BANK_W),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .clk(clk),
            .en(bank_en[h][e][b]),
            .we(bank_we[h][b]),
            .addr(bank_addr[h][e][b]),
            .wdata(write_data[h][b]),
            .rdata(bank_rdata[h][e][b])
        );
      end
    end
  end

  // Output register after the RAM
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      read_half_q[e] <= rd_half[e];
      for (int b = 0; b < LANES; b++) begin
        read_data_q[e][b] <= bank_rdata[read_half_q[e]][e][b];
      end
    end
  end

endmodule
