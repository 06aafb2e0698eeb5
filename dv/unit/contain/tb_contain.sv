// Containment counters and tenant sequencing against models of the other units
module tb_contain;
  import bnp_pkg::*;

  localparam int PHASE_CYCLES = 60000;
  localparam int WATCHDOG_CYCLES = 400000;
  // A tenant held idle this long while in reset must have been cleared
  localparam int CLEAR_BOUND = 16;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;
  int reads = 0;
  int clears = 0;
  int carries_seen = 0;

  bnp_reg_if reg_bus ();
  bnp_ctrl_if ctrl ();
  bnp_cnt_if cnt ();
  bnp_dmactl_if dma_status ();

  bnp_contain dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_bus   (reg_bus),
      .ctrl      (ctrl),
      .cnt       (cnt),
      .dma_status(dma_status)
  );

  task automatic fail(input string what);
    errors++;
    $error("contain: %s (cycle %0d)", what, cycle);
    if (errors > 20) $fatal(1, "contain: too many errors");
  endtask

  // Counter model
  longint unsigned m_count[6][TENANTS];
  bit [31:0] m_snapshot[6][TENANTS];
  longint unsigned m_cycles;
  bit [31:0] m_cycles_snapshot;

  typedef struct {
    bit err;
    bit [31:0] data;
    bit check;
    int addr;
  } expect_t;
  expect_t expect_q[$];

  function automatic void model_reset();
    for (int k = 0; k < 6; k++) begin
      for (int t = 0; t < TENANTS; t++) begin
        m_count[k][t] = 0;
        m_snapshot[k][t] = 0;
      end
    end
    m_cycles = 0;
    m_cycles_snapshot = 0;
    expect_q.delete();
  endfunction

  // Expected answer for an access, as the register map defines it
  function automatic expect_t model_access(input bit write, input int addr);
    expect_t e;
    int page;
    int offset;
    e = '{1'b0, 32'd0, 1'b1, addr};
    page = addr >> 12;
    offset = addr & 32'hFFF;
    if (addr % 4 != 0) begin
      e.err = 1'b1;
    end else if (page == 0 && (offset == 'h010 || offset == 'h014)) begin
      if (!write && offset == 'h010) begin
        e.data = m_cycles[31:0];
        m_cycles_snapshot = m_cycles[63:32];
      end else if (!write) begin
        e.data = m_cycles_snapshot;
      end
    end else if (page >= 1 && page <= 16 && offset >= 'h050 && offset < 'h080) begin
      int k;
      int t;
      k = (offset - 'h050) / 8;
      t = page - 1;
      if (!write && offset % 8 == 0) begin
        e.data = m_count[k][t][31:0];
        m_snapshot[k][t] = m_count[k][t][63:32];
      end else if (!write) begin
        e.data = m_snapshot[k][t];
      end
    end else begin
      e.err = 1'b1;
    end
    return e;
  endfunction

  // Requests are modelled at the cycle they are presented, against the counts up to
  // the previous cycle; events of the same cycle count for later requests.
  always @(posedge clk) begin
    if (rst_n) begin
      if (reg_bus.req_valid) expect_q.push_back(model_access(reg_bus.req_write, reg_bus.req_addr));
      if (reg_bus.resp_valid) begin
        expect_t e;
        if (expect_q.size() == 0) fail("answer without a request");
        else begin
          e = expect_q.pop_front();
          checks++;
          if (reg_bus.resp_err != e.err)
            fail($sformatf("0x%05x answered err %0d", e.addr, reg_bus.resp_err));
          else if (e.check && reg_bus.resp_rdata != e.data)
            fail($sformatf("0x%05x gave 0x%08x, expected 0x%08x", e.addr, reg_bus.resp_rdata,
                           e.data));
        end
      end
      if (cnt.charge_valid) begin
        if ((m_count[0][cnt.charge_tenant] & 64'hFFFF_FFFF) + cnt.charge_cycles >= 64'h1_0000_0000)
          carries_seen++;
        m_count[0][cnt.charge_tenant] += cnt.charge_cycles;
      end
      if (cnt.rd_valid) m_count[1][cnt.rd_tenant] += 64 * cnt.rd_beats;
      if (cnt.wr_valid) m_count[2][cnt.wr_tenant] += 64 * cnt.wr_beats;
      if (cnt.job_valid) m_count[3][cnt.job_tenant] += 1;
      if (cnt.job_valid && cnt.job_error) m_count[4][cnt.job_tenant] += 1;
      if (cnt.drop_valid) m_count[4][cnt.drop_tenant] += 1;
      if (cnt.deny_valid) m_count[5][cnt.deny_tenant] += 1;
      m_cycles++;
    end
  end

  // Event sources
  bit events_on = 1'b0;
  int read_rate = 30;

  function automatic logic [TENANT_W-1:0] pick_tenant();
    return ($urandom_range(0, 1) == 0) ? TENANT_W'($urandom_range(0, 1)) : TENANT_W'($urandom);
  endfunction

  function automatic int counter_address();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return 'h010;
    if (pick < 8) return 'h014;
    if (pick < 11) return $urandom_range(0, 'h1FFFF) & ~3;
    if (pick < 13) return $urandom_range(0, 'h1FFFF);
    return 'h1000 * (pick_tenant() + 1) + 'h050 + 4 * $urandom_range(0, 11);
  endfunction

  // Focused mode: one counter charged every cycle and read low, high, low, high
  bit focus_on = 1'b0;
  bit focus_high = 1'b0;

  always @(negedge clk) begin
    if (focus_on) begin
      cnt.charge_valid <= 1'b1;
      cnt.charge_tenant <= TENANT_W'(9);
      cnt.charge_cycles <= CHARGE_W'($urandom_range(24'hF00000, 24'hFFFFFF));
      reg_bus.req_valid <= 1'b1;
      reg_bus.req_write <= 1'b0;
      reg_bus.req_addr <= LITE_ADDR_W'('h1000 * 10 + (focus_high ? 'h054 : 'h050));
      focus_high <= !focus_high;
    end else if (events_on) begin
      cnt.charge_valid <= ($urandom_range(0, 1) == 0);
      cnt.charge_tenant <= pick_tenant();
      cnt.charge_cycles <= CHARGE_W'($urandom_range(24'hC00000, 24'hFFFFFF));
      cnt.rd_valid <= ($urandom_range(0, 1) == 0);
      cnt.rd_tenant <= pick_tenant();
      cnt.rd_beats <= 9'($urandom_range(1, 256));
      cnt.wr_valid <= ($urandom_range(0, 1) == 0);
      cnt.wr_tenant <= pick_tenant();
      cnt.wr_beats <= 9'($urandom_range(1, 256));
      cnt.deny_valid <= ($urandom_range(0, 2) == 0);
      cnt.deny_tenant <= pick_tenant();
      cnt.job_valid <= ($urandom_range(0, 2) == 0);
      cnt.job_tenant <= pick_tenant();
      cnt.job_error <= ($urandom_range(0, 1) == 0);
      cnt.drop_valid <= ($urandom_range(0, 2) == 0);
      cnt.drop_tenant <= pick_tenant();
      reg_bus.req_valid <= ($urandom_range(0, 99) < read_rate);
      reg_bus.req_write <= ($urandom_range(0, 9) == 0);
      reg_bus.req_addr <= LITE_ADDR_W'(counter_address());
      reg_bus.req_wdata <= $urandom;
      reg_bus.req_wstrb <= 4'($urandom);
    end else begin
      cnt.charge_valid <= 1'b0;
      cnt.rd_valid <= 1'b0;
      cnt.wr_valid <= 1'b0;
      cnt.deny_valid <= 1'b0;
      cnt.job_valid <= 1'b0;
      cnt.drop_valid <= 1'b0;
      reg_bus.req_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetcher, scheduler and DMA status as seen by containment
  // ---------------------------------------------------------------------------
  bit sequencing_on = 1'b0;
  int idle_run[TENANTS];
  bit [TENANTS-1:0] cleared_since_request;

  always @(negedge clk) begin
    if (sequencing_on) begin
      ctrl.reset_req <= '0;
      for (int t = 0; t < TENANTS; t++) begin
        if ($urandom_range(0, 199) == 0) ctrl.reset_req[t] <= 1'b1;
        if ($urandom_range(0, 99) == 0) ctrl.drain_req[t] <= ~ctrl.drain_req[t];
        if ($urandom_range(0, 99) == 0) ctrl.abort_req[t] <= ~ctrl.abort_req[t];
        // A tenant in reset winds down, otherwise it comes and goes
        if (ctrl.silent[t]) begin
          if ($urandom_range(0, 7) == 0) ctrl.fetch_idle[t] <= 1'b1;
          if ($urandom_range(0, 7) == 0) ctrl.jobs_idle[t] <= 1'b1;
          if ($urandom_range(0, 7) == 0) ctrl.cpl_busy[t] <= 1'b0;
          if ($urandom_range(0, 7) == 0) dma_status.tenant_busy[t] <= 1'b0;
        end else begin
          if ($urandom_range(0, 15) == 0) ctrl.fetch_idle[t] <= ~ctrl.fetch_idle[t];
          if ($urandom_range(0, 15) == 0) ctrl.jobs_idle[t] <= ~ctrl.jobs_idle[t];
          if ($urandom_range(0, 15) == 0) ctrl.cpl_busy[t] <= ~ctrl.cpl_busy[t];
          if ($urandom_range(0, 15) == 0) dma_status.tenant_busy[t] <= ~dma_status.tenant_busy[t];
        end
      end
      if ($urandom_range(0, 499) == 0) dma_status.quiet <= ~dma_status.quiet;
    end else begin
      ctrl.reset_req <= '0;
    end
  end

  // Checks of the orders and status
  logic [TENANTS-1:0] prev_reset_req;
  logic [TENANTS-1:0] prev_clear;
  logic [TENANTS-1:0] prev_in_reset;
  logic [TENANTS-1:0] prev_idle;
  logic [TENANTS-1:0] prev_drained;
  logic [TENANTS-1:0] prev_halted;
  logic prev_all_idle;
  bit prev_valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      cleared_since_request <= '1;
      for (int t = 0; t < TENANTS; t++) idle_run[t] <= 0;
    end else begin
      logic [TENANTS-1:0] idle_now;
      idle_now = ctrl.fetch_idle & ctrl.jobs_idle & ~ctrl.cpl_busy & ~dma_status.tenant_busy;
      checks++;
      if (ctrl.hold != (ctrl.drain_req | ctrl.abort_req | ctrl.in_reset)) fail("hold");
      if (ctrl.abort != (ctrl.abort_req | ctrl.in_reset)) fail("abort");
      if (ctrl.silent != ctrl.in_reset) fail("silent");
      if (ctrl.quiet != dma_status.quiet) fail("quiet");
      if (prev_valid) begin
        if (ctrl.drained != prev_drained) fail("drained");
        if (ctrl.halted != prev_halted) fail("halted");
        if (ctrl.idle != prev_all_idle) fail("idle");
        for (int t = 0; t < TENANTS; t++) begin
          if (prev_reset_req[t] && !ctrl.in_reset[t]) fail($sformatf("tenant %0d not in reset", t));
          if (ctrl.clear[t] && !ctrl.in_reset[t]) fail($sformatf("clear %0d outside reset", t));
          if (ctrl.clear[t] && prev_clear[t]) fail($sformatf("clear %0d longer than a cycle", t));
          if (ctrl.clear[t] && !prev_idle[t]) fail($sformatf("clear %0d of a busy tenant", t));
          if (ctrl.clear[t] && cleared_since_request[t])
            fail($sformatf("clear %0d without a reset request", t));
          if (prev_clear[t] && !prev_reset_req[t] && ctrl.in_reset[t])
            fail($sformatf("tenant %0d stays in reset after its clear", t));
          if (!ctrl.in_reset[t] && prev_in_reset[t] && !prev_clear[t])
            fail($sformatf("tenant %0d left reset without a clear", t));
          // the DMA cut follows the request and ends with the clear pulse
          if (dma_status.tenant_flush[t] != (prev_reset_req[t] || (prev_in_reset[t] && !prev_clear[t])))
            fail($sformatf("DMA cut of tenant %0d", t));
          if (idle_run[t] > CLEAR_BOUND)
            fail($sformatf("tenant %0d idle in reset but not cleared", t));
        end
      end
      for (int t = 0; t < TENANTS; t++) begin
        if (ctrl.clear[t]) clears++;
        if (ctrl.reset_req[t]) cleared_since_request[t] <= 1'b0;
        else if (ctrl.clear[t]) cleared_since_request[t] <= 1'b1;
        idle_run[t] <= (ctrl.in_reset[t] && !ctrl.clear[t] && !ctrl.reset_req[t] && idle_now[t]) ?
            idle_run[t] + 1 : 0;
      end
      prev_valid <= 1'b1;
      prev_reset_req <= ctrl.reset_req;
      prev_clear <= ctrl.clear;
      prev_in_reset <= ctrl.in_reset;
      prev_idle <= idle_now;
      prev_drained <= ctrl.drain_req & ctrl.fetch_idle & ctrl.jobs_idle & ~ctrl.cpl_busy;
      prev_halted <= ctrl.abort_req & ctrl.fetch_idle & ctrl.jobs_idle & ~ctrl.cpl_busy;
      prev_all_idle <= (&ctrl.jobs_idle) && (&ctrl.fetch_idle) && !(|ctrl.cpl_busy) &&
          !(|dma_status.tenant_busy) && !dma_status.quiet;
    end
  end

  task automatic drain_answers();
    events_on = 1'b0;
    repeat (8) @(posedge clk);
    checks++;
    if (expect_q.size() != 0) fail("requests left without an answer");
  endtask

  // Every counter read once, low word then high word
  task automatic read_every_counter();
    for (int t = 0; t < TENANTS; t++) begin
      for (int k = 0; k < 12; k++) begin
        @(negedge clk);
        reg_bus.req_valid <= 1'b1;
        reg_bus.req_write <= 1'b0;
        reg_bus.req_addr <= LITE_ADDR_W'('h1000 * (t + 1) + 'h050 + 4 * k);
      end
    end
    @(negedge clk);
    reg_bus.req_valid <= 1'b0;
    repeat (6) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 3;
    void'($urandom(seed));
    rst_n = 1'b0;
    reg_bus.req_valid = 1'b0;
    reg_bus.req_write = 1'b0;
    reg_bus.req_addr = '0;
    reg_bus.req_wdata = '0;
    reg_bus.req_wstrb = '0;
    cnt.charge_valid = 1'b0;
    cnt.rd_valid = 1'b0;
    cnt.wr_valid = 1'b0;
    cnt.deny_valid = 1'b0;
    cnt.job_valid = 1'b0;
    cnt.drop_valid = 1'b0;
    ctrl.drain_req = '0;
    ctrl.abort_req = '0;
    ctrl.reset_req = '0;
    ctrl.fetch_idle = '1;
    ctrl.jobs_idle = '1;
    ctrl.cpl_busy = '0;
    dma_status.tenant_busy = '0;
    dma_status.quiet = 1'b1;
    dma_status.take_valid = 1'b0;
    dma_status.take_tenant = '0;
    dma_status.take_bytes = '0;
    dma_status.bucket_ok = '0;
    dma_status.slot_busy = '0;
    model_reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Counters and reads at once, with sequencing traffic alongside
    events_on = 1'b1;
    sequencing_on = 1'b1;
    repeat (PHASE_CYCLES) @(posedge clk);
    drain_answers();
    read_every_counter();
    $display("contain: random phase done, %0d checks, %0d clears, %0d carries", checks, clears,
             carries_seen);

    // A low-word read in the cycle a carry is still on its way
    focus_on = 1'b1;
    repeat (PHASE_CYCLES / 2) @(posedge clk);
    focus_on = 1'b0;
    drain_answers();
    $display("contain: focused carry phase done, %0d carries", carries_seen);

    // Block reset in the middle of traffic, then everything again from zero
    events_on = 1'b1;
    repeat ($urandom_range(100, 1000)) @(posedge clk);
    @(negedge clk);
    events_on = 1'b0;
    sequencing_on = 1'b0;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    ctrl.reset_req = '0;
    rst_n = 1'b1;
    @(posedge clk);
    #0;
    checks++;
    if (ctrl.in_reset != 0 || ctrl.clear != 0 || ctrl.drained != 0 || ctrl.halted != 0)
      fail("tenant state after block reset");
    read_every_counter();
    events_on = 1'b1;
    sequencing_on = 1'b1;
    repeat (PHASE_CYCLES / 2) @(posedge clk);
    drain_answers();
    read_every_counter();

    if (carries_seen == 0) fail("no carry into a high word was exercised");
    if (clears == 0) fail("no tenant reset completed");
    if (errors != 0) $fatal(1, "contain: %0d errors", errors);
    $display("PASS contain (%0d checks, %0d clears, %0d carries)", checks, clears, carries_seen);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "contain: watchdog");
  end
endmodule
