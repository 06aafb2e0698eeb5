// Register pages of the host interface: the global and tenant registers, doorbell
// and completion-consumer checks, ring indices and interrupts. A request is decoded
// in one cycle and takes effect in the next, where its answer is formed.
// Counter accesses are passed on to the containment unit. A tenant clear from
// containment is held back while completion writes of that tenant are in flight.
module bnp_host_regs
  import bnp_pkg::*;
  import bnp_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   issue_valid,
    input logic                   issue_write,
    input logic [LITE_ADDR_W-1:0] issue_addr,
    input logic [LITE_DATA_W-1:0] issue_wdata,
    input logic [LITE_STRB_W-1:0] issue_wstrb,

    output logic                   done_valid,
    output logic                   done_write,
    output logic                   done_err,
    output logic [LITE_DATA_W-1:0] done_rdata,
    output logic                   done_forward,

    // Counter access towards containment
    output logic                   forward_valid,
    output logic                   forward_write,
    output logic [LITE_ADDR_W-1:0] forward_addr,
    output logic [LITE_DATA_W-1:0] forward_wdata,
    output logic [LITE_STRB_W-1:0] forward_wstrb,

    // Completion writer
    output logic [TENANTS-1:0][AXI_ADDR_W-1:BEAT_SHIFT] cring_base,
    output logic [TENANTS-1:0][RING_IDX_W-1:0] cring_size,
    output logic [TENANTS-1:0] clear_now,
    input logic [TENANTS-1:0] writer_busy,
    input logic posted_valid,
    input logic [TENANT_W-1:0] posted_tenant,
    input logic posted_job_error,
    input logic posted_write_error,

    output logic [TENANTS-1:0] irq,

    // Tenant control towards containment
    output logic [TENANTS-1:0] drain_req,
    output logic [TENANTS-1:0] abort_req,
    output logic [TENANTS-1:0] reset_req,
    input logic [TENANTS-1:0] tenant_clear,
    input logic [TENANTS-1:0] tenant_drained,
    input logic [TENANTS-1:0] tenant_halted,
    input logic [TENANTS-1:0] tenant_in_reset,
    input logic block_idle,
    input logic block_quiet,
    input logic wait_overrun_seen,

    bnp_cfg_if.host  cfg,
    bnp_ring_if.host ring,
    bnp_cnt_if.host  cnt
);
  localparam int GRANULE_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int WINDOW_W = $clog2(WINDOWS);
  localparam int LOW_GRANULE_W = LITE_DATA_W - BEAT_SHIFT;
  localparam int INT_BITS = 2;
  localparam int ERR_BITS = 5;

  // Interrupt and error bits
  localparam int INT_CPL = 0;
  localparam int INT_ERR = 1;
  localparam int ERR_DB_RANGE = 0;
  localparam int ERR_DB_OVERRUN = 1;
  localparam int ERR_CONS_RANGE = 2;
  localparam int ERR_JOB_ERROR = 3;
  localparam int ERR_CPL_WRITE = 4;
  localparam int STATUS_WAIT_OVERRUN = 2;

  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [RING_IDX_W-1:0] index_t;

  // Decode and execute stage
  logic exec_valid;
  logic exec_write;
  reg_e exec_reg;
  logic [TENANT_W-1:0] exec_tenant;
  logic [WINDOW_W-1:0] exec_window;
  logic exec_tenant_page;
  logic [LITE_ADDR_W-1:0] exec_addr;
  logic [LITE_DATA_W-1:0] exec_wdata;
  logic [LITE_STRB_W-1:0] exec_wstrb;

  bnp_host_decode u_decode (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue_write     (issue_write),
      .issue_addr      (issue_addr),
      .issue_wdata     (issue_wdata),
      .issue_wstrb     (issue_wstrb),
      .exec_valid      (exec_valid),
      .exec_write      (exec_write),
      .exec_reg        (exec_reg),
      .exec_tenant     (exec_tenant),
      .exec_window     (exec_window),
      .exec_tenant_page(exec_tenant_page),
      .exec_addr       (exec_addr),
      .exec_wdata      (exec_wdata),
      .exec_wstrb      (exec_wstrb)
  );

  // Register state
  logic [QUANTUM_W-1:0] quantum;
  logic [TENANTS-1:0] enable;
  logic [TENANTS-1:0] drain;
  logic [TENANTS-1:0] abort;
  logic wait_overrun;
  logic [TENANTS-1:0][WEIGHT_W-1:0] weight;
  logic [TENANTS-1:0][RWEIGHT_W-1:0] rweight;
  logic [TENANTS-1:0][BUCKET_RATE_W-1:0] bucket_rate;
  logic [TENANTS-1:0] bucket_limit_en;
  logic [TENANTS-1:0][BUCKET_DEPTH_W-1:0] bucket_depth;
  granule_t win_base[TENANTS][WINDOWS];
  granule_t win_limit[TENANTS][WINDOWS];
  logic [TENANTS-1:0][WINDOWS-1:0] win_rd_en;
  logic [TENANTS-1:0][WINDOWS-1:0] win_wr_en;

  granule_t dring_base[TENANTS];
  index_t dring_size[TENANTS];
  index_t head[TENANTS];
  index_t tail[TENANTS];
  granule_t cring_base_q[TENANTS];
  index_t cring_size_q[TENANTS];
  index_t prod[TENANTS];
  index_t cons[TENANTS];
  index_t reserved[TENANTS];
  // Unread records plus reservations plus one, kept so that ring room is one compare
  index_t claim_plus_one[TENANTS];
  logic [INT_BITS-1:0] int_status[TENANTS];
  logic [INT_BITS-1:0] int_enable[TENANTS];
  logic [ERR_BITS-1:0] err_status[TENANTS];

  logic [TENANTS-1:0] reset_pending;
  logic [TENANTS-1:0] clear_pending;
  logic [TENANTS-1:0] page_blocked;

  assign page_blocked = tenant_in_reset | reset_pending | clear_pending;

  // Read view
  logic exec_err;
  logic [LITE_DATA_W-1:0] exec_rdata;
  logic [LITE_DATA_W-1:0] byte_mask;
  logic [LITE_DATA_W-1:0] merged;
  logic [LITE_DATA_W-1:0] set_bits;
  logic exec_commit;
  granule_t sel_win_base;
  granule_t sel_win_limit;

  for (genvar b = 0; b < LITE_STRB_W; b++) begin : g_mask
    assign byte_mask[8*b+:8] = {8{exec_wstrb[b]}};
  end

  assign exec_err = (exec_reg == R_NONE) || (exec_tenant_page && page_blocked[exec_tenant]);
  assign exec_commit = exec_valid && exec_write && !exec_err;
  assign sel_win_base = win_base[exec_tenant][exec_window];
  assign sel_win_limit = win_limit[exec_tenant][exec_window];

  always_comb begin
    exec_rdata = '0;
    case (exec_reg)
      R_ID: exec_rdata = BLOCK_ID;
      R_CONFIG: exec_rdata = {RELEASE_MAJOR, RELEASE_MINOR, 8'(TENANTS), 8'(STREAMS), 8'(LANES)};
      R_STATUS: exec_rdata = {29'd0, wait_overrun, block_quiet, block_idle};
      R_QUANTUM: exec_rdata = 32'(quantum);
      R_ENABLE: exec_rdata = 32'(enable);
      R_DRAIN: exec_rdata = 32'(drain);
      R_ABORT: exec_rdata = 32'(abort);
      R_RESET, R_IN_RESET: exec_rdata = 32'(page_blocked);
      R_DRAINED: exec_rdata = 32'(tenant_drained);
      R_HALTED: exec_rdata = 32'(tenant_halted);
      R_ENGINES: exec_rdata = 32'(8'(ENGINES));
      R_WEIGHT: exec_rdata = {rweight[exec_tenant], 8'd0, weight[exec_tenant]};
      R_BUCKET_RATE: exec_rdata = {bucket_limit_en[exec_tenant], 15'd0, bucket_rate[exec_tenant]};
      R_BUCKET_DEPTH: exec_rdata = bucket_depth[exec_tenant];
      R_WIN_BASE_LO: exec_rdata = {sel_win_base[LOW_GRANULE_W-1:0], 6'h00};
      R_WIN_BASE_HI: exec_rdata = 32'(sel_win_base[GRANULE_W-1:LOW_GRANULE_W]);
      R_WIN_LIMIT_LO: exec_rdata = {sel_win_limit[LOW_GRANULE_W-1:0], 6'h3F};
      R_WIN_LIMIT_HI: begin
        exec_rdata = {
          14'd0,
          win_wr_en[exec_tenant][exec_window],
          win_rd_en[exec_tenant][exec_window],
          8'd0,
          sel_win_limit[GRANULE_W-1:LOW_GRANULE_W]
        };
      end
      R_DRING_BASE_LO: exec_rdata = {dring_base[exec_tenant][LOW_GRANULE_W-1:0], 6'h00};
      R_DRING_BASE_HI: exec_rdata = 32'(dring_base[exec_tenant][GRANULE_W-1:LOW_GRANULE_W]);
      R_DRING_SIZE: exec_rdata = 32'(dring_size[exec_tenant]);
      R_DRING_HEAD: exec_rdata = 32'(head[exec_tenant]);
      R_DRING_TAIL: exec_rdata = 32'(tail[exec_tenant]);
      R_CRING_BASE_LO: exec_rdata = {cring_base_q[exec_tenant][LOW_GRANULE_W-1:0], 6'h00};
      R_CRING_BASE_HI: exec_rdata = 32'(cring_base_q[exec_tenant][GRANULE_W-1:LOW_GRANULE_W]);
      R_CRING_SIZE: exec_rdata = 32'(cring_size_q[exec_tenant]);
      R_CRING_PROD: exec_rdata = 32'(prod[exec_tenant]);
      R_CRING_CONS: exec_rdata = 32'(cons[exec_tenant]);
      R_INT_STATUS: exec_rdata = 32'(int_status[exec_tenant]);
      R_INT_ENABLE: exec_rdata = 32'(int_enable[exec_tenant]);
      R_ERR_STATUS: exec_rdata = 32'(err_status[exec_tenant]);
      default: exec_rdata = '0;
    endcase
  end

  assign merged   = (exec_rdata & ~byte_mask) | (exec_wdata & byte_mask);
  assign set_bits = exec_wdata & byte_mask;

  function automatic logic writes(input reg_e target);
    return exec_commit && (exec_reg == target);
  endfunction

  // Doorbell check
  // With head and tail inside the ring, a new tail is legal exactly when it lies in
  // the forward span from the tail up to the head, so plain compares replace the
  // modular sums.
  index_t doorbell_value;
  index_t doorbell_head;
  index_t doorbell_tail;
  logic   doorbell_write;
  logic   doorbell_range;
  logic   doorbell_inside;
  logic   doorbell_accept;
  logic   doorbell_overrun;

  assign doorbell_head = head[exec_tenant];
  assign doorbell_tail = tail[exec_tenant];
  assign doorbell_value = (doorbell_tail & ~byte_mask[RING_IDX_W-1:0]) |
      (exec_wdata[RING_IDX_W-1:0] & byte_mask[RING_IDX_W-1:0]);
  assign doorbell_write = writes(R_DRING_TAIL);
  assign doorbell_range = (doorbell_value >= dring_size[exec_tenant]);
  assign doorbell_inside = (doorbell_head <= doorbell_tail) ?
      (doorbell_value >= doorbell_tail || doorbell_value < doorbell_head) :
      (doorbell_value >= doorbell_tail && doorbell_value < doorbell_head);
  assign doorbell_accept = doorbell_write && !doorbell_range && doorbell_inside;
  assign doorbell_overrun = doorbell_write && !doorbell_range && !doorbell_inside;

  // Consumer check
  index_t cons_value;
  index_t cons_old;
  index_t cons_prod;
  logic   cons_write;
  logic   cons_range;
  logic   cons_inside;
  logic   cons_accept;

  assign cons_old = cons[exec_tenant];
  assign cons_prod = prod[exec_tenant];
  assign cons_value = (cons_old & ~byte_mask[RING_IDX_W-1:0]) |
      (exec_wdata[RING_IDX_W-1:0] & byte_mask[RING_IDX_W-1:0]);
  assign cons_write = writes(R_CRING_CONS);
  assign cons_range = (cons_value >= cring_size_q[exec_tenant]);
  assign cons_inside = (cons_old <= cons_prod) ?
      (cons_value >= cons_old && cons_value <= cons_prod) :
      (cons_value >= cons_old || cons_value <= cons_prod);
  assign cons_accept = cons_write && !cons_range && cons_inside;

  // Consumer advance, taken off the ring claim two cycles later. Until then the
  // claim is high, which only withholds room.
  logic advance_valid;
  logic [TENANT_W-1:0] advance_tenant;
  logic [RING_IDX_W:0] advance_diff;
  index_t advance_size;
  logic release_valid;
  logic [TENANT_W-1:0] release_tenant;
  index_t release_amount;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_valid <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      advance_valid <= cons_accept;
      release_valid <= advance_valid && !clear_now[advance_tenant];
    end
  end

  always_ff @(posedge clk) begin
    advance_tenant <= exec_tenant;
    advance_diff <= {1'b0, cons_value} - {1'b0, cons_old};
    advance_size <= cring_size_q[exec_tenant];
    release_tenant <= advance_tenant;
    release_amount <= advance_diff[RING_IDX_W] ? advance_diff[RING_IDX_W-1:0] + advance_size :
        advance_diff[RING_IDX_W-1:0];
  end

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum <= QUANTUM_W'(QUANTUM_RESET);
      enable <= '0;
      drain <= '0;
      abort <= '0;
      wait_overrun <= 1'b0;
      weight <= '0;
      rweight <= '0;
      bucket_rate <= '0;
      bucket_limit_en <= '0;
      bucket_depth <= '0;
      win_rd_en <= '0;
      win_wr_en <= '0;
      for (int t = 0; t < TENANTS; t++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          win_base[t][w]  <= '0;
          win_limit[t][w] <= '0;
        end
      end
    end else begin
      if (writes(R_QUANTUM)) begin
        quantum <= merged[QUANTUM_W-1:0];
      end
      if (writes(R_ENABLE)) begin
        enable <= merged[TENANTS-1:0];
      end
      if (writes(R_DRAIN)) begin
        drain <= merged[TENANTS-1:0];
      end
      if (writes(R_ABORT)) begin
        abort <= merged[TENANTS-1:0];
      end
      if (wait_overrun_seen) begin
        wait_overrun <= 1'b1;
      end else if (writes(R_STATUS) && set_bits[STATUS_WAIT_OVERRUN]) begin
        wait_overrun <= 1'b0;
      end
      if (writes(R_WEIGHT)) begin
        weight[exec_tenant]  <= merged[WEIGHT_W-1:0];
        rweight[exec_tenant] <= merged[31:16];
      end
      if (writes(R_BUCKET_RATE)) begin
        bucket_rate[exec_tenant] <= merged[BUCKET_RATE_W-1:0];
        bucket_limit_en[exec_tenant] <= merged[31];
      end
      if (writes(R_BUCKET_DEPTH)) begin
        bucket_depth[exec_tenant] <= merged;
      end
      if (writes(R_WIN_BASE_LO)) begin
        win_base[exec_tenant][exec_window][LOW_GRANULE_W-1:0] <= merged[31:BEAT_SHIFT];
      end
      if (writes(R_WIN_BASE_HI)) begin
        win_base[exec_tenant][exec_window][GRANULE_W-1:LOW_GRANULE_W] <= merged[7:0];
      end
      if (writes(R_WIN_LIMIT_LO)) begin
        win_limit[exec_tenant][exec_window][LOW_GRANULE_W-1:0] <= merged[31:BEAT_SHIFT];
      end
      if (writes(R_WIN_LIMIT_HI)) begin
        win_limit[exec_tenant][exec_window][GRANULE_W-1:LOW_GRANULE_W] <= merged[7:0];
        win_rd_en[exec_tenant][exec_window] <= merged[16];
        win_wr_en[exec_tenant][exec_window] <= merged[17];
      end
    end
  end

  // Tenant ring bases and sizes, kept over a tenant reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        dring_base[t]   <= '0;
        dring_size[t]   <= '0;
        cring_base_q[t] <= '0;
        cring_size_q[t] <= '0;
      end
    end else begin
      if (writes(R_DRING_BASE_LO)) begin
        dring_base[exec_tenant][LOW_GRANULE_W-1:0] <= merged[31:BEAT_SHIFT];
      end
      if (writes(R_DRING_BASE_HI)) begin
        dring_base[exec_tenant][GRANULE_W-1:LOW_GRANULE_W] <= merged[7:0];
      end
      if (writes(R_DRING_SIZE)) begin
        dring_size[exec_tenant] <= merged[RING_IDX_W-1:0];
      end
      if (writes(R_CRING_BASE_LO)) begin
        cring_base_q[exec_tenant][LOW_GRANULE_W-1:0] <= merged[31:BEAT_SHIFT];
      end
      if (writes(R_CRING_BASE_HI)) begin
        cring_base_q[exec_tenant][GRANULE_W-1:LOW_GRANULE_W] <= merged[7:0];
      end
      if (writes(R_CRING_SIZE)) begin
        cring_size_q[exec_tenant] <= merged[RING_IDX_W-1:0];
      end
    end
  end

  // Ring index steps
  index_t head_step;
  index_t prod_step;
  index_t head_next;
  index_t prod_next;

  assign head_step = head[ring.advance_tenant] + 1'b1;
  assign head_next = (head_step >= dring_size[ring.advance_tenant]) ? '0 : head_step;
  assign prod_step = prod[posted_tenant] + 1'b1;
  assign prod_next = (prod_step >= cring_size_q[posted_tenant]) ? '0 : prod_step;

  // Tenant indices, reservations and interrupts
  logic [TENANTS-1:0][ERR_BITS-1:0] err_set;
  logic [TENANTS-1:0][ERR_BITS-1:0] err_clear;
  logic [TENANTS-1:0][INT_BITS-1:0] int_set;
  logic [TENANTS-1:0][INT_BITS-1:0] int_clear;
  logic [TENANTS-1:0] take_hit;
  logic [TENANTS-1:0] post_hit;
  logic [TENANTS-1:0] release_hit;

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      take_hit[t] = ring.take_valid && (ring.take_tenant == TENANT_W'(t));
      post_hit[t] = posted_valid && (posted_tenant == TENANT_W'(t));
      release_hit[t] = release_valid && (release_tenant == TENANT_W'(t));
      err_set[t] = '0;
      if (exec_tenant == TENANT_W'(t)) begin
        err_set[t][ERR_DB_RANGE]   = doorbell_write && doorbell_range;
        err_set[t][ERR_DB_OVERRUN] = doorbell_overrun;
        err_set[t][ERR_CONS_RANGE] = cons_write && !cons_accept;
      end
      if (post_hit[t]) begin
        err_set[t][ERR_JOB_ERROR] = posted_job_error;
        err_set[t][ERR_CPL_WRITE] = posted_write_error;
      end
      int_set[t][INT_CPL] = post_hit[t];
      int_set[t][INT_ERR] = |err_set[t];
      err_clear[t] = (writes(R_ERR_STATUS) && exec_tenant == TENANT_W'(t)) ?
          set_bits[ERR_BITS-1:0] : '0;
      int_clear[t] = (writes(R_INT_STATUS) && exec_tenant == TENANT_W'(t)) ?
          set_bits[INT_BITS-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        head[t] <= '0;
        tail[t] <= '0;
        prod[t] <= '0;
        cons[t] <= '0;
        reserved[t] <= '0;
        claim_plus_one[t] <= index_t'(1);
        int_status[t] <= '0;
        int_enable[t] <= '0;
        err_status[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (clear_now[t]) begin
          head[t] <= '0;
          tail[t] <= '0;
          prod[t] <= '0;
          cons[t] <= '0;
          reserved[t] <= '0;
          claim_plus_one[t] <= index_t'(1);
          int_status[t] <= '0;
          int_enable[t] <= '0;
          err_status[t] <= '0;
        end else begin
          if (ring.advance_valid && ring.advance_tenant == TENANT_W'(t)) begin
            head[t] <= head_next;
          end
          if (doorbell_accept && exec_tenant == TENANT_W'(t)) begin
            tail[t] <= doorbell_value;
          end
          if (post_hit[t]) begin
            prod[t] <= prod_next;
          end
          if (cons_accept && exec_tenant == TENANT_W'(t)) begin
            cons[t] <= cons_value;
          end
          if (writes(R_INT_ENABLE) && exec_tenant == TENANT_W'(t)) begin
            int_enable[t] <= merged[INT_BITS-1:0];
          end
          reserved[t] <= reserved[t] + index_t'(take_hit[t]) - index_t'(post_hit[t]);
          claim_plus_one[t] <= claim_plus_one[t] + index_t'(take_hit[t]) -
              (release_hit[t] ? release_amount : '0);
          int_status[t] <= (int_status[t] & ~int_clear[t]) | int_set[t];
          err_status[t] <= (err_status[t] & ~err_clear[t]) | err_set[t];
        end
      end
    end
  end

  // Tenant reset handshake
  logic [TENANTS-1:0] reset_bits;
  logic [TENANTS-1:0] clear_request;

  assign reset_bits = writes(R_RESET) ? set_bits[TENANTS-1:0] : '0;
  assign clear_request = tenant_clear | clear_pending;
  assign clear_now = clear_request & ~writer_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_pending <= '0;
      clear_pending <= '0;
      reset_req     <= '0;
    end else begin
      reset_pending <= (reset_pending & ~tenant_in_reset) | reset_bits;
      clear_pending <= clear_request & ~clear_now;
      reset_req     <= reset_bits;
    end
  end

  // Answers, forwarded accesses and events
  logic forward;

  assign forward = exec_valid && (exec_reg == R_COUNTER) && !exec_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      forward_valid <= 1'b0;
      cnt.job_valid <= 1'b0;
      cnt.drop_valid <= 1'b0;
      irq <= '0;
    end else begin
      done_valid <= exec_valid;
      forward_valid <= forward;
      cnt.job_valid <= posted_valid;
      cnt.drop_valid <= doorbell_write && !doorbell_accept;
      for (int t = 0; t < TENANTS; t++) begin
        irq[t] <= |(int_status[t] & int_enable[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    done_write <= exec_write;
    done_err <= exec_err;
    done_rdata <= (exec_write || exec_err) ? '0 : exec_rdata;
    done_forward <= forward;
    forward_write <= exec_write;
    forward_addr <= exec_addr;
    forward_wdata <= exec_wdata;
    forward_wstrb <= exec_wstrb;
    cnt.job_tenant <= posted_tenant;
    cnt.job_error <= posted_job_error;
    cnt.drop_tenant <= exec_tenant;
  end

  // Outputs
  assign drain_req   = drain;
  assign abort_req   = abort;
  assign cfg.enable  = enable;
  assign cfg.weight  = weight;
  assign cfg.rweight = rweight;
  assign cfg.quantum = quantum;

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    for (genvar w = 0; w < WINDOWS; w++) begin : g_window
      assign cfg.window[t][w] = '{
              base: win_base[t][w],
              limit: win_limit[t][w],
              rd_en: win_rd_en[t][w],
              wr_en: win_wr_en[t][w]
          };
    end
    assign cfg.bucket[t] = '{
            limit_en: bucket_limit_en[t],
            rate: bucket_rate[t],
            depth: bucket_depth[t]
        };
    assign ring.base[t] = {dring_base[t], BEAT_SHIFT'(0)};
    assign ring.head[t] = head[t];
    assign ring.pending[t] = (tail[t] != head[t]) && !page_blocked[t];
    assign ring.cpl_room[t] = (cring_size_q[t] >= index_t'(2)) &&
        (claim_plus_one[t] < cring_size_q[t]) && !page_blocked[t];
    assign cring_base[t] = cring_base_q[t];
    assign cring_size[t] = cring_size_q[t];
  end

endmodule
