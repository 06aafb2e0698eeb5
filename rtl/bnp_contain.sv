// Containment: per-tenant drain, abort and reset sequencing, and the 64-bit usage
// counters. Each counter source owns one adder that updates the low word in the
// cycle its event arrives and carries into the high word one cycle later. Reads
// add a carry still in flight, so a low-word read and its high-word snapshot always
// form one value. A reset cuts the tenant off the DMA, waits for the tenant to go
// idle, pulses clear for one cycle and then leaves IN_RESET.
module bnp_contain
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnp_reg_if.target     reg_bus,
    bnp_ctrl_if.contain   ctrl,
    bnp_cnt_if.contain    cnt,
    bnp_dmactl_if.contain dma_status
);
  localparam int WORD_W = LITE_DATA_W;
  localparam int KINDS = 6;
  localparam int KIND_W = $clog2(KINDS);
  localparam int LANES_IN = 7;
  // Cycles to let hold and abort reach the fetcher and scheduler before idle is trusted
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam logic [PAGE_4K_SHIFT-1:0] COUNTER_OFFSET = 12'h050;
  localparam logic [PAGE_4K_SHIFT-1:0] COUNTER_END = 12'h080;
  localparam logic [PAGE_4K_SHIFT-1:0] CYCLES_LO_OFFSET = 12'h010;
  localparam logic [PAGE_4K_SHIFT-1:0] CYCLES_HI_OFFSET = 12'h014;

  typedef enum logic [KIND_W-1:0] {
    K_ARRAY = 3'd0,
    K_READ = 3'd1,
    K_WRITE = 3'd2,
    K_JOBS = 3'd3,
    K_ERRORS = 3'd4,
    K_DENIALS = 3'd5
  } kind_e;

  typedef logic [WORD_W-1:0] word_t;

  // Event lanes
  // Job errors and dropped doorbells both count as ERRORS. Two events of one tenant
  // in a cycle ride on the job lane as an add of two.
  logic [LANES_IN-1:0] lane_valid;
  logic [LANES_IN-1:0][TENANT_W-1:0] lane_tenant;
  word_t lane_amount[LANES_IN];
  kind_e lane_kind[LANES_IN];
  logic errors_same_tenant;

  assign errors_same_tenant = cnt.job_valid && cnt.job_error && cnt.drop_valid &&
      (cnt.job_tenant == cnt.drop_tenant);

  always_comb begin
    lane_valid[0]  = cnt.charge_valid;
    lane_tenant[0] = cnt.charge_tenant;
    lane_amount[0] = word_t'(cnt.charge_cycles);
    lane_kind[0]   = K_ARRAY;
    lane_valid[1]  = cnt.rd_valid;
    lane_tenant[1] = cnt.rd_tenant;
    lane_amount[1] = word_t'(cnt.rd_beats) << BEAT_SHIFT;
    lane_kind[1]   = K_READ;
    lane_valid[2]  = cnt.wr_valid;
    lane_tenant[2] = cnt.wr_tenant;
    lane_amount[2] = word_t'(cnt.wr_beats) << BEAT_SHIFT;
    lane_kind[2]   = K_WRITE;
    lane_valid[3]  = cnt.job_valid;
    lane_tenant[3] = cnt.job_tenant;
    lane_amount[3] = word_t'(1);
    lane_kind[3]   = K_JOBS;
    lane_valid[4]  = cnt.job_valid && cnt.job_error;
    lane_tenant[4] = cnt.job_tenant;
    lane_amount[4] = errors_same_tenant ? word_t'(2) : word_t'(1);
    lane_kind[4]   = K_ERRORS;
    lane_valid[5]  = cnt.drop_valid && !errors_same_tenant;
    lane_tenant[5] = cnt.drop_tenant;
    lane_amount[5] = word_t'(1);
    lane_kind[5]   = K_ERRORS;
    lane_valid[6]  = cnt.deny_valid;
    lane_tenant[6] = cnt.deny_tenant;
    lane_amount[6] = word_t'(1);
    lane_kind[6]   = K_DENIALS;
  end

  // Counter words
  word_t count_lo[KINDS][TENANTS];
  word_t count_hi[KINDS][TENANTS];
  logic [LANES_IN-1:0][WORD_W:0] lane_sum;
  logic [LANES_IN-1:0] carry_valid;
  logic [LANES_IN-1:0][TENANT_W-1:0] carry_tenant;
  word_t carry_sum[LANES_IN];

  always_comb begin
    for (int l = 0; l < LANES_IN; l++) begin
      lane_sum[l]  = {1'b0, count_lo[lane_kind[l]][lane_tenant[l]]} + {1'b0, lane_amount[l]};
      carry_sum[l] = count_hi[lane_kind[l]][carry_tenant[l]] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_valid <= '0;
      for (int k = 0; k < KINDS; k++) begin
        for (int t = 0; t < TENANTS; t++) begin
          count_lo[k][t] <= '0;
          count_hi[k][t] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < LANES_IN; l++) begin
        carry_valid[l] <= lane_valid[l] && lane_sum[l][WORD_W];
        if (lane_valid[l]) begin
          count_lo[lane_kind[l]][lane_tenant[l]] <= lane_sum[l][WORD_W-1:0];
        end
        if (carry_valid[l]) begin
          count_hi[lane_kind[l]][carry_tenant[l]] <= carry_sum[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    carry_tenant <= lane_tenant;
  end

  // Cycle counter
  word_t cycles_lo;
  word_t cycles_hi;
  logic  cycles_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_lo <= '0;
      cycles_hi <= '0;
      cycles_carry <= 1'b0;
    end else begin
      cycles_lo <= cycles_lo + 1'b1;
      cycles_carry <= (cycles_lo == '1);
      cycles_hi <= cycles_hi + word_t'(cycles_carry);
    end
  end

  // Read decode and capture
  logic [LITE_ADDR_W-PAGE_4K_SHIFT-1:0] req_page;
  logic [PAGE_4K_SHIFT-1:0] req_offset;
  logic req_aligned;
  logic req_tenant_page;
  logic [TENANT_W-1:0] req_tenant;
  kind_e req_kind;
  logic req_is_cycles;
  logic req_is_counter;
  logic req_high;
  logic [PAGE_4K_SHIFT-1:0] req_rel;
  logic req_carry;

  assign req_page = reg_bus.req_addr[LITE_ADDR_W-1:PAGE_4K_SHIFT];
  assign req_offset = reg_bus.req_addr[PAGE_4K_SHIFT-1:0];
  assign req_aligned = (reg_bus.req_addr[1:0] == 2'b00);
  assign req_tenant_page = (req_page != '0) && (!req_page[$high(
      req_page
  )] || req_page[$high(
      req_page
  )-1:0] == '0);
  assign req_tenant = req_page[TENANT_W-1:0] - 1'b1;
  assign req_rel = req_offset - COUNTER_OFFSET;
  assign req_kind = kind_e'(req_rel[KIND_W+2:3]);
  assign req_high = reg_bus.req_addr[2];
  assign req_is_cycles = (req_page == '0) &&
      (req_offset == CYCLES_LO_OFFSET || req_offset == CYCLES_HI_OFFSET);
  assign req_is_counter = req_aligned && (req_is_cycles || (req_tenant_page &&
      req_offset >= COUNTER_OFFSET && req_offset < COUNTER_END));

  always_comb begin
    req_carry = 1'b0;
    for (int l = 0; l < LANES_IN; l++) begin
      req_carry = req_carry || (carry_valid[l] && lane_kind[l] == req_kind &&
          carry_tenant[l] == req_tenant);
    end
  end

  logic cap_valid;
  logic cap_write;
  logic cap_err;
  logic cap_cycles;
  logic cap_high;
  kind_e cap_kind;
  logic [TENANT_W-1:0] cap_tenant;
  word_t cap_lo;
  word_t cap_hi;
  logic cap_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
    end else begin
      cap_valid <= reg_bus.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_bus.req_valid) begin
      cap_write <= reg_bus.req_write;
      cap_err <= !req_is_counter;
      cap_cycles <= req_is_cycles;
      cap_high <= req_high;
      cap_kind <= req_kind;
      cap_tenant <= req_tenant;
      cap_lo <= req_is_cycles ? cycles_lo : count_lo[req_kind][req_tenant];
      cap_hi <= req_is_cycles ? cycles_hi : count_hi[req_kind][req_tenant];
      cap_carry <= req_is_cycles ? cycles_carry : req_carry;
    end
  end

  // Snapshot and answer
  word_t snapshot[KINDS][TENANTS];
  word_t cycles_snapshot;
  word_t cap_hi_now;
  logic cap_read;

  assign cap_hi_now = cap_hi + word_t'(cap_carry);
  assign cap_read   = cap_valid && !cap_write && !cap_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_snapshot <= '0;
      for (int k = 0; k < KINDS; k++) begin
        for (int t = 0; t < TENANTS; t++) begin
          snapshot[k][t] <= '0;
        end
      end
    end else if (cap_read && !cap_high) begin
      if (cap_cycles) begin
        cycles_snapshot <= cap_hi_now;
      end else begin
        snapshot[cap_kind][cap_tenant] <= cap_hi_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_bus.resp_valid <= 1'b0;
    end else begin
      reg_bus.resp_valid <= cap_valid;
    end
  end

  always_ff @(posedge clk) begin
    reg_bus.resp_err <= cap_err;
    if (!cap_read) begin
      reg_bus.resp_rdata <= '0;
    end else if (!cap_high) begin
      reg_bus.resp_rdata <= cap_lo;
    end else if (cap_cycles) begin
      reg_bus.resp_rdata <= cycles_snapshot;
    end else begin
      reg_bus.resp_rdata <= snapshot[cap_kind][cap_tenant];
    end
  end

  // Tenant reset sequence
  typedef enum logic [1:0] {
    TS_RUN,
    TS_WAIT,
    TS_CLEAR
  } tenant_state_e;

  tenant_state_e tenant_state[TENANTS];
  logic [SETTLE_W-1:0] settle[TENANTS];
  logic [TENANTS-1:0] tenant_idle;

  assign tenant_idle = ctrl.jobs_idle & ctrl.fetch_idle & ~dma_status.tenant_busy & ~ctrl.cpl_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        tenant_state[t] <= TS_RUN;
        settle[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        case (tenant_state[t])
          TS_RUN: begin
            if (ctrl.reset_req[t]) begin
              tenant_state[t] <= TS_WAIT;
              settle[t] <= SETTLE_W'(SETTLE_CYCLES);
            end
          end
          TS_WAIT: begin
            if (settle[t] != '0) begin
              settle[t] <= settle[t] - 1'b1;
            end else if (tenant_idle[t]) begin
              tenant_state[t] <= TS_CLEAR;
            end
          end
          default: begin
            if (ctrl.reset_req[t]) begin
              tenant_state[t] <= TS_WAIT;
              settle[t] <= SETTLE_W'(SETTLE_CYCLES);
            end else begin
              tenant_state[t] <= TS_RUN;
            end
          end
        endcase
      end
    end
  end

  // Orders and status
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      ctrl.in_reset[t] = (tenant_state[t] != TS_RUN);
      ctrl.clear[t] = (tenant_state[t] == TS_CLEAR);
    end
  end

  // The DMA cut starts the cycle after the RESET write takes effect, one cycle
  // before its AXI4-Lite response can be valid, and ends with the clear pulse.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_status.tenant_flush <= '0;
    end else begin
      dma_status.tenant_flush <= ctrl.reset_req | (ctrl.in_reset & ~ctrl.clear);
    end
  end

  assign ctrl.hold   = ctrl.drain_req | ctrl.abort_req | ctrl.in_reset;
  assign ctrl.abort  = ctrl.abort_req | ctrl.in_reset;
  assign ctrl.silent = ctrl.in_reset;
  assign ctrl.quiet  = dma_status.quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.drained <= '0;
      ctrl.halted <= '0;
      ctrl.idle <= 1'b0;
    end else begin
      ctrl.drained <= ctrl.drain_req & ctrl.fetch_idle & ctrl.jobs_idle & ~ctrl.cpl_busy;
      ctrl.halted <= ctrl.abort_req & ctrl.fetch_idle & ctrl.jobs_idle & ~ctrl.cpl_busy;
      ctrl.idle <= (&ctrl.jobs_idle) && (&ctrl.fetch_idle) && !(|ctrl.cpl_busy) &&
          !(|dma_status.tenant_busy) && !dma_status.quiet;
    end
  end

  // Unused monitor fields
  logic unused_monitor;

  assign unused_monitor = ^{dma_status.take_valid, dma_status.take_tenant, dma_status.take_bytes,
      dma_status.bucket_ok, dma_status.slot_busy, reg_bus.req_wdata, reg_bus.req_wstrb,
      req_rel};
endmodule
