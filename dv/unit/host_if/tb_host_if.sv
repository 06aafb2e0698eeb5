// Host interface with containment behind it, against a register model of the spec
module tb_host_if;
  import bnp_pkg::*;

  localparam int RANDOM_OPS = 4000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESET_MASK_RANDOM = 32'hF000;

  // Block release and tenant count of CONFIG in the register map
  localparam logic [3:0] MAJOR_RELEASE = 4'd1;
  localparam logic [3:0] MINOR_RELEASE = 4'd0;
  localparam int MAP_TENANTS = 16;
  localparam int MAP_ENGINES = 2;
  localparam int MAP_QUANTUM_RESET = 36864;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  // DUT wiring
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [LITE_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [LITE_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [TENANTS-1:0] irq;

  bnp_cfg_if cfg ();
  bnp_ring_if ring ();
  bnp_cpl_if cpl ();
  bnp_dma_wr_if cpl_wr ();
  bnp_reg_if reg_bus ();
  bnp_ctrl_if ctrl ();
  bnp_cnt_if cnt ();
  bnp_dmactl_if dma_status ();

  bnp_host_if dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .cfg           (cfg),
      .ring          (ring),
      .cpl           (cpl),
      .cpl_wr        (cpl_wr),
      .reg_bus       (reg_bus),
      .ctrl          (ctrl),
      .cnt           (cnt)
  );

  bnp_contain u_contain (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_bus   (reg_bus),
      .ctrl      (ctrl),
      .cnt       (cnt),
      .dma_status(dma_status)
  );

  task automatic fail(input string what);
    errors++;
    $error("host_if: %s (cycle %0d)", what, cycle);
    if (errors > 20) $fatal(1, "host_if: too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Register model, written from the register map
  // ---------------------------------------------------------------------------
  bit [31:0] store[int];
  bit [15:0] m_head[TENANTS];
  bit [15:0] m_tail[TENANTS];
  bit [15:0] m_prod[TENANTS];
  bit [15:0] m_cons[TENANTS];
  int m_reserved[TENANTS];
  bit [1:0] m_int[TENANTS];
  bit [4:0] m_err[TENANTS];
  bit [15:0] m_in_reset;
  bit m_wait_overrun;
  longint unsigned m_count[6][TENANTS];
  bit [31:0] m_snapshot[6][TENANTS];
  bit [TENANTS-1:0] m_fetch_idle;
  bit [TENANTS-1:0] m_jobs_idle;

  function automatic int page_base(int t);
    return 32'h1000 * (t + 1);
  endfunction

  function automatic int tmod(int value, int size);
    int r;
    r = value % size;
    return (r < 0) ? r + size : r;
  endfunction

  function automatic void model_reset();
    store.delete();
    store[32'h00C] = MAP_QUANTUM_RESET;
    for (int t = 0; t < TENANTS; t++) begin
      m_head[t] = 0;
      m_tail[t] = 0;
      m_prod[t] = 0;
      m_cons[t] = 0;
      m_reserved[t] = 0;
      m_int[t] = 0;
      m_err[t] = 0;
      for (int k = 0; k < 6; k++) begin
        m_count[k][t] = 0;
        m_snapshot[k][t] = 0;
      end
    end
    m_in_reset = 0;
    m_wait_overrun = 0;
  endfunction

  function automatic void model_clear(int t);
    m_head[t] = 0;
    m_tail[t] = 0;
    m_prod[t] = 0;
    m_cons[t] = 0;
    m_reserved[t] = 0;
    m_int[t] = 0;
    m_err[t] = 0;
    store[page_base(t) + 32'h44] = 0;
    m_in_reset[t] = 1'b0;
  endfunction

  function automatic bit [31:0] get(int addr);
    return store.exists(addr) ? store[addr] : 32'd0;
  endfunction

  function automatic void set_err(int t, int bit_index);
    m_err[t][bit_index] = 1'b1;
    m_int[t][1] = 1'b1;
  endfunction

  // Access kinds
  typedef enum {
    K_BAD,
    K_RO,
    K_RW,
    K_STATUS,
    K_RESET,
    K_CYCLES,
    K_DRAINED,
    K_HALTED,
    K_IN_RESET,
    K_HEAD,
    K_TAIL,
    K_PROD,
    K_CONS,
    K_INT,
    K_ERR,
    K_COUNTER
  } kind_e;

  // Classify an address: kind, writable mask, constant read bits and tenant
  function automatic kind_e classify(input int addr, output bit [31:0] mask,
                                     output bit [31:0] fixed, output int tenant);
    int page;
    int offset;
    page = addr >> 12;
    offset = addr & 32'hFFF;
    mask = 0;
    fixed = 0;
    tenant = -1;
    if (addr % 4 != 0) return K_BAD;
    if (page == 0) begin
      case (offset)
        32'h000: begin
          fixed = 32'h5550_4E42;
          return K_RO;
        end
        32'h004: begin
          fixed = {MAJOR_RELEASE, MINOR_RELEASE, 8'(MAP_TENANTS), 8'(STREAMS), 8'(LANES)};
          return K_RO;
        end
        32'h008: return K_STATUS;
        32'h00C: begin
          mask = 32'h00FF_FFFF;
          return K_RW;
        end
        32'h010, 32'h014: return K_CYCLES;
        32'h018, 32'h01C, 32'h020: begin
          mask = 32'hFFFF;
          return K_RW;
        end
        32'h024: return K_RESET;
        32'h028: return K_DRAINED;
        32'h02C: return K_HALTED;
        32'h030: return K_IN_RESET;
        32'h034: begin
          fixed = MAP_ENGINES;
          return K_RO;
        end
        default: ;
      endcase
      if (offset >= 32'h040 && offset < 32'h080) begin
        mask = 32'hFFFF_00FF;
        return K_RW;
      end
      if (offset >= 32'h080 && offset < 32'h100) begin
        mask = (offset % 8 == 0) ? 32'h8000_FFFF : 32'hFFFF_FFFF;
        return K_RW;
      end
      if (offset >= 32'h100 && offset < 32'h500) begin
        case (offset % 16)
          0: mask = 32'hFFFF_FFC0;
          4: mask = 32'h0000_00FF;
          8: begin
            mask  = 32'hFFFF_FFC0;
            fixed = 32'h3F;
          end
          default: mask = 32'h0003_00FF;
        endcase
        return K_RW;
      end
      return K_BAD;
    end
    if (page >= 1 && page <= 16) begin
      tenant = page - 1;
      case (offset)
        32'h000, 32'h020: mask = 32'hFFFF_FFC0;
        32'h004, 32'h024: mask = 32'hFF;
        32'h008, 32'h028: mask = 32'hFFFF;
        32'h044: mask = 32'h3;
        default: ;
      endcase
      case (offset)
        32'h000, 32'h004, 32'h008, 32'h020, 32'h024, 32'h028, 32'h044: return K_RW;
        32'h00C: return K_HEAD;
        32'h010: return K_TAIL;
        32'h02C: return K_PROD;
        32'h030: return K_CONS;
        32'h040: return K_INT;
        32'h048: return K_ERR;
        default: ;
      endcase
      if (offset >= 32'h050 && offset < 32'h080) return K_COUNTER;
      return K_BAD;
    end
    return K_BAD;
  endfunction

  function automatic bit [31:0] byte_mask(input bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  // One access as the spec defines it. Returns the error flag and read data.
  function automatic void model_access(input bit write, input int addr, input bit [31:0] data,
                                       input bit [3:0] strb, output bit err,
                                       output bit [31:0] rdata, output bit check_data);
    bit [31:0] mask;
    bit [31:0] fixed;
    bit [31:0] bm;
    bit [31:0] value;
    int t;
    int offset;
    int size;
    kind_e kind;
    kind = classify(addr, mask, fixed, t);
    bm = byte_mask(strb);
    err = 1'b0;
    rdata = 0;
    check_data = 1'b1;
    offset = addr & 32'hFFF;
    if (kind == K_BAD || (t >= 0 && m_in_reset[t])) begin
      err = 1'b1;
      return;
    end
    case (kind)
      K_RO: rdata = fixed;
      K_RW: begin
        if (write) store[addr] = ((get(addr) & ~bm) | (data & bm)) & mask;
        rdata = (get(addr) & mask) | fixed;
      end
      K_STATUS: begin
        if (write && data[2] && strb[0]) m_wait_overrun = 1'b0;
        rdata = {29'd0, m_wait_overrun, dma_status.quiet,
                 (&m_jobs_idle) && (&m_fetch_idle) && !dma_status.quiet &&
                     !(|dma_status.tenant_busy)};
      end
      K_RESET: begin
        if (write) m_in_reset |= 16'(data & bm);
        rdata = 32'(m_in_reset);
      end
      K_IN_RESET: rdata = 32'(m_in_reset);
      K_DRAINED: rdata = 32'(get(32'h01C) & m_fetch_idle & m_jobs_idle);
      K_HALTED: rdata = 32'(get(32'h020) & m_fetch_idle & m_jobs_idle);
      K_CYCLES: check_data = 1'b0;
      K_HEAD: rdata = 32'(m_head[t]);
      K_PROD: rdata = 32'(m_prod[t]);
      K_TAIL: begin
        if (write) begin
          value = (32'(m_tail[t]) & ~bm) | (data & bm);
          size = get(page_base(t) + 32'h008);
          if (value[15:0] >= size) begin
            set_err(t, 0);
            m_count[4][t]++;
          end else if (tmod(value[15:0] - m_tail[t], size) + tmod(m_tail[t] - m_head[t], size) >
                       size - 1) begin
            set_err(t, 1);
            m_count[4][t]++;
          end else begin
            m_tail[t] = value[15:0];
          end
        end
        rdata = 32'(m_tail[t]);
      end
      K_CONS: begin
        if (write) begin
          value = (32'(m_cons[t]) & ~bm) | (data & bm);
          size  = get(page_base(t) + 32'h028);
          if (value[15:0] >= size ||
              tmod(value[15:0] - m_cons[t], size) > tmod(m_prod[t] - m_cons[t], size)) begin
            set_err(t, 2);
          end else begin
            m_cons[t] = value[15:0];
          end
        end
        rdata = 32'(m_cons[t]);
      end
      K_INT: begin
        if (write) m_int[t] &= ~2'(data & bm);
        rdata = 32'(m_int[t]);
      end
      K_ERR: begin
        if (write) m_err[t] &= ~5'(data & bm);
        rdata = 32'(m_err[t]);
      end
      K_COUNTER: begin
        int k;
        k = (offset - 32'h050) / 8;
        if (!write) begin
          if (offset % 8 == 0) begin
            rdata = m_count[k][t][31:0];
            m_snapshot[k][t] = m_count[k][t][63:32];
          end else begin
            rdata = m_snapshot[k][t];
          end
        end
      end
      default: ;
    endcase
    if (write) rdata = 0;
  endfunction

  function automatic bit model_room(int t);
    int size;
    size = get(page_base(t) + 32'h028);
    if (size < 2) return 1'b0;
    return tmod(m_prod[t] - m_cons[t], size) + m_reserved[t] < size - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite master with random skew and back-pressure
  // ---------------------------------------------------------------------------
  typedef struct {
    int addr;
    bit [31:0] data;
    bit [3:0] strb;
  } write_t;

  typedef struct {
    bit write;
    bit err;
    bit [31:0] data;
    bit check;
    int addr;
  } expect_t;

  write_t aw_q[$];
  write_t w_q[$];
  int ar_q[$];
  int mon_aw[$];
  write_t mon_w[$];
  expect_t expect_q[$];
  bit bfm_enable = 1'b0;
  int valid_rate = 70;
  int ready_rate = 70;
  bit [31:0] last_rdata;
  bit last_err;
  int unchecked_reads = 0;
  int responses = 0;
  longint first_accept_cycle = -1;
  longint release_cycle = -1;

  always @(posedge clk) begin
    if (!bfm_enable) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_arvalid <= 1'b0;
      s_axil_bready  <= 1'b0;
      s_axil_rready  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) void'(aw_q.pop_front());
      if (!(s_axil_awvalid && !s_axil_awready)) begin
        if (aw_q.size() > 0 && $urandom_range(0, 99) < valid_rate) begin
          s_axil_awvalid <= 1'b1;
          s_axil_awaddr  <= LITE_ADDR_W'(aw_q[0].addr);
        end else begin
          s_axil_awvalid <= 1'b0;
          s_axil_awaddr  <= LITE_ADDR_W'($urandom);
        end
      end
      if (s_axil_wvalid && s_axil_wready) void'(w_q.pop_front());
      if (!(s_axil_wvalid && !s_axil_wready)) begin
        if (w_q.size() > 0 && $urandom_range(0, 99) < valid_rate) begin
          s_axil_wvalid <= 1'b1;
          s_axil_wdata  <= w_q[0].data;
          s_axil_wstrb  <= w_q[0].strb;
        end else begin
          s_axil_wvalid <= 1'b0;
        end
      end
      if (s_axil_arvalid && s_axil_arready) void'(ar_q.pop_front());
      if (!(s_axil_arvalid && !s_axil_arready)) begin
        if (ar_q.size() > 0 && $urandom_range(0, 99) < valid_rate) begin
          s_axil_arvalid <= 1'b1;
          s_axil_araddr  <= LITE_ADDR_W'(ar_q[0]);
        end else begin
          s_axil_arvalid <= 1'b0;
        end
      end
      s_axil_bready <= ($urandom_range(0, 99) < ready_rate);
      s_axil_rready <= ($urandom_range(0, 99) < ready_rate);
    end
  end

  // Acceptance monitor and response checker
  always @(posedge clk) begin
    if (rst_n) begin
      expect_t e;
      bit err;
      bit [31:0] rdata;
      bit check;
      if ((s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready)) begin
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
      end
      if (s_axil_awvalid && s_axil_awready) mon_aw.push_back(int'(s_axil_awaddr));
      if (s_axil_wvalid && s_axil_wready) mon_w.push_back('{0, s_axil_wdata, s_axil_wstrb});
      if (mon_aw.size() > 0 && mon_w.size() > 0) begin
        write_t w;
        int addr;
        addr = mon_aw.pop_front();
        w = mon_w.pop_front();
        model_access(1'b1, addr, w.data, w.strb, err, rdata, check);
        expect_q.push_back('{1'b1, err, 32'd0, 1'b0, addr});
      end
      if (s_axil_arvalid && s_axil_arready) begin
        model_access(1'b0, int'(s_axil_araddr), 32'd0, 4'd0, err, rdata, check);
        if (unchecked_reads > 0) begin
          check = 1'b0;
          unchecked_reads--;
        end
        expect_q.push_back('{1'b0, err, rdata, check, int'(s_axil_araddr)});
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (expect_q.size() == 0) fail("B response with nothing outstanding");
        else begin
          e = expect_q.pop_front();
          checks++;
          responses++;
          if (!e.write) fail($sformatf("B response where read of 0x%05x was due", e.addr));
          else if (s_axil_bresp != (e.err ? RESP_SLVERR : RESP_OKAY))
            fail($sformatf("write 0x%05x bresp %0d, expected err %0d", e.addr, s_axil_bresp,
                           e.err));
        end
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (expect_q.size() == 0) fail("R response with nothing outstanding");
        else begin
          e = expect_q.pop_front();
          checks++;
          responses++;
          last_rdata = s_axil_rdata;
          last_err = (s_axil_rresp != RESP_OKAY);
          if (e.write) fail($sformatf("R response where write of 0x%05x was due", e.addr));
          else if (s_axil_rresp != (e.err ? RESP_SLVERR : RESP_OKAY))
            fail($sformatf("read 0x%05x rresp %0d, expected err %0d", e.addr, s_axil_rresp,
                           e.err));
          else if (e.check && s_axil_rdata != e.data)
            fail($sformatf("read 0x%05x gave 0x%08x, expected 0x%08x", e.addr, s_axil_rdata,
                           e.data));
        end
      end
    end
  end

  task automatic axi_write(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    aw_q.push_back('{addr, data, strb});
    w_q.push_back('{addr, data, strb});
  endtask

  task automatic axi_read(input int addr);
    ar_q.push_back(addr);
  endtask

  task automatic settle_bfm();
    int guard;
    guard = 0;
    while (aw_q.size() || w_q.size() || ar_q.size() || expect_q.size() || mon_aw.size() ||
           mon_w.size()) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "host_if: AXI traffic does not finish");
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic read_value(input int addr, output bit [31:0] value);
    settle_bfm();
    axi_read(addr);
    settle_bfm();
    value = last_rdata;
  endtask

  // ---------------------------------------------------------------------------
  // Other units: fetcher, scheduler, DMA
  // ---------------------------------------------------------------------------
  initial begin
    ring.take_valid = 1'b0;
    ring.take_tenant = '0;
    ring.advance_valid = 1'b0;
    ring.advance_tenant = '0;
    ctrl.fetch_idle = '0;
    ctrl.jobs_idle = '0;
    ctrl.wait_overrun = 1'b0;
    cnt.charge_valid = 1'b0;
    cnt.charge_tenant = '0;
    cnt.charge_cycles = '0;
    cnt.rd_valid = 1'b0;
    cnt.rd_tenant = '0;
    cnt.rd_beats = '0;
    cnt.wr_valid = 1'b0;
    cnt.wr_tenant = '0;
    cnt.wr_beats = '0;
    cnt.deny_valid = 1'b0;
    cnt.deny_tenant = '0;
    dma_status.take_valid = 1'b0;
    dma_status.take_tenant = '0;
    dma_status.take_bytes = '0;
    dma_status.bucket_ok = '0;
    dma_status.slot_busy = '0;
    dma_status.tenant_busy = '0;
    dma_status.quiet = 1'b1;
    cpl.valid = 1'b0;
    cpl.tenant = '0;
    cpl.rec = '0;
  end

  task automatic set_idle(input bit [TENANTS-1:0] fetch_idle, input bit [TENANTS-1:0] jobs_idle);
    @(negedge clk);
    ctrl.fetch_idle = fetch_idle;
    ctrl.jobs_idle = jobs_idle;
    m_fetch_idle = fetch_idle;
    m_jobs_idle = jobs_idle;
    repeat (4) @(posedge clk);
  endtask

  task automatic fetch_take(input int t);
    @(negedge clk);
    ring.take_valid = 1'b1;
    ring.take_tenant = TENANT_W'(t);
    m_reserved[t]++;
    @(negedge clk);
    ring.take_valid = 1'b0;
  endtask

  task automatic fetch_advance(input int t);
    int size;
    @(negedge clk);
    ring.advance_valid = 1'b1;
    ring.advance_tenant = TENANT_W'(t);
    size = get(page_base(t) + 32'h008);
    m_head[t] = (m_head[t] + 1 >= size) ? 0 : m_head[t] + 1;
    @(negedge clk);
    ring.advance_valid = 1'b0;
  endtask

  // Completion records as the scheduler hands them over
  typedef struct {
    int tenant;
    cpl_rec_t rec;
    int index;
  } record_t;

  record_t send_q[$];
  record_t accepted_q[$];
  record_t requested_q[$];
  record_t written_q[$];
  int next_index[TENANTS];
  int cpl_rate = 60;
  int posted = 0;
  int job_events[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= 1'b0;
    end else begin
      if (cpl.valid && cpl.ready) begin
        record_t r;
        int size;
        r = send_q.pop_front();
        size = get(page_base(r.tenant) + 32'h028);
        r.index = next_index[r.tenant];
        next_index[r.tenant] = (next_index[r.tenant] + 1) % size;
        accepted_q.push_back(r);
      end
      if (!(cpl.valid && !cpl.ready)) begin
        if (send_q.size() > 0 && !(cpl.valid && cpl.ready && send_q.size() == 0) &&
            $urandom_range(0, 99) < cpl_rate) begin
          cpl.valid  <= 1'b1;
          cpl.tenant <= TENANT_W'(send_q[0].tenant);
          cpl.rec    <= send_q[0].rec;
        end else begin
          cpl.valid <= 1'b0;
        end
      end
    end
  end

  // DMA write client responder with random latency and error injection
  int req_ready_rate = 60;
  int data_ready_rate = 60;
  int resp_error_rate = 10;
  int max_latency = 40;
  bit hold_responses = 1'b0;
  longint resp_due[$];
  dma_err_e resp_kind[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_wr.req_ready <= 1'b0;
      cpl_wr.data_ready <= 1'b0;
      cpl_wr.resp_valid <= 1'b0;
      cpl_wr.resp_err <= DE_OK;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        record_t r;
        logic [AXI_ADDR_W-1:0] base;
        logic [AXI_ADDR_W-1:0] expected;
        if (accepted_q.size() == 0) fail("completion write request without a record");
        else begin
          r = accepted_q.pop_front();
          base = {get(page_base(r.tenant) + 32'h024)[7:0],
                  get(page_base(r.tenant) + 32'h020)[31:6], 6'd0};
          expected = (base + 40'(16 * r.index)) & ~40'h3F;
          checks++;
          if (cpl_wr.req.addr != expected)
            fail($sformatf("record of tenant %0d index %0d at 0x%010x, expected 0x%010x",
                           r.tenant, r.index, cpl_wr.req.addr, expected));
          if (cpl_wr.req.tenant != TENANT_W'(r.tenant) || cpl_wr.req.beats_m1 != 0 ||
              cpl_wr.req.slot_valid)
            fail("completion write request fields");
          requested_q.push_back(r);
        end
      end
      if (cpl_wr.data_valid && cpl_wr.data_ready) begin
        record_t r;
        logic [AXI_STRB_W-1:0] strb;
        int lane;
        if (requested_q.size() == 0) fail("completion data before its request");
        else begin
          r = requested_q.pop_front();
          lane = r.index % 4;
          strb = '0;
          strb[16*lane+:16] = '1;
          checks++;
          if (cpl_wr.strb != strb) fail($sformatf("record strobes for lane %0d", lane));
          if (cpl_wr.data[128*lane+:128] != r.rec) fail("record data");
          if (!cpl_wr.data_last) fail("record data_last");
          written_q.push_back(r);
          resp_due.push_back(((resp_due.size() > 0 && resp_due[$] > cycle) ? resp_due[$] :
                                                                             cycle) +
                             $urandom_range(1, max_latency));
          resp_kind.push_back(($urandom_range(0, 99) < resp_error_rate) ?
                              (($urandom_range(0, 1) == 0) ? DE_BUS : DE_WINDOW) : DE_OK);
        end
      end
      cpl_wr.req_ready  <= ($urandom_range(0, 99) < req_ready_rate);
      cpl_wr.data_ready <= ($urandom_range(0, 99) < data_ready_rate);
      cpl_wr.resp_valid <= 1'b0;
      if (resp_due.size() > 0 && resp_due[0] <= cycle && !hold_responses) begin
        record_t r;
        dma_err_e kind;
        int t;
        int size;
        void'(resp_due.pop_front());
        kind = resp_kind.pop_front();
        r = written_q.pop_front();
        cpl_wr.resp_valid <= 1'b1;
        cpl_wr.resp_err <= kind;
        // Posting as the spec describes it
        t = r.tenant;
        size = get(page_base(t) + 32'h028);
        m_prod[t] = (m_prod[t] + 1) % size;
        m_reserved[t]--;
        m_int[t][0] = 1'b1;
        if (r.rec.status != ST_OK) set_err(t, 3);
        if (kind != DE_OK) set_err(t, 4);
        m_count[3][t]++;
        if (r.rec.status != ST_OK) m_count[4][t]++;
        job_events.push_back(t * 2 + (r.rec.status != ST_OK));
        posted++;
      end
    end
  end

  // Job and drop events towards containment
  int drop_events = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt.job_valid) begin
        int e;
        if (job_events.size() == 0) fail("job event without a posted record");
        else begin
          e = job_events.pop_front();
          checks++;
          if (cnt.job_tenant != TENANT_W'(e / 2) || cnt.job_error != e[0])
            fail("job event tenant or error flag");
        end
      end
      if (cnt.drop_valid) drop_events++;
    end
  end

  // Writer busy for every tenant with a record between intake and response.
  // A tenant clear waits on this flag, so a gap would let a clear overtake a write.
  always @(negedge clk) begin
    if (rst_n) begin
      logic [TENANTS-1:0] in_flight;
      in_flight = '0;
      foreach (accepted_q[i]) in_flight[accepted_q[i].tenant] = 1'b1;
      foreach (requested_q[i]) in_flight[requested_q[i].tenant] = 1'b1;
      foreach (written_q[i]) in_flight[written_q[i].tenant] = 1'b1;
      if (in_flight != '0) checks++;
      if ((in_flight & ~dut.writer_busy) != '0)
        fail($sformatf("writer busy 0x%0h with records of 0x%0h in flight", dut.writer_busy,
                       in_flight));
    end
  end

  // Usage events as the scheduler and DMA report them
  task automatic usage_events(input int count, input bit big);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      cnt.charge_valid = ($urandom_range(0, 1) == 1);
      cnt.charge_tenant = TENANT_W'($urandom);
      cnt.charge_cycles = big ? CHARGE_W'($urandom_range(24'hE00000, 24'hFFFFFF)) :
          CHARGE_W'($urandom_range(0, 1000));
      cnt.rd_valid = ($urandom_range(0, 1) == 1);
      cnt.rd_tenant = TENANT_W'($urandom);
      cnt.rd_beats = 9'($urandom_range(1, 256));
      cnt.wr_valid = ($urandom_range(0, 1) == 1);
      cnt.wr_tenant = TENANT_W'($urandom);
      cnt.wr_beats = 9'($urandom_range(1, 256));
      cnt.deny_valid = ($urandom_range(0, 3) == 1);
      cnt.deny_tenant = TENANT_W'($urandom);
      if (cnt.charge_valid) m_count[0][cnt.charge_tenant] += cnt.charge_cycles;
      if (cnt.rd_valid) m_count[1][cnt.rd_tenant] += 64 * cnt.rd_beats;
      if (cnt.wr_valid) m_count[2][cnt.wr_tenant] += 64 * cnt.wr_beats;
      if (cnt.deny_valid) m_count[5][cnt.deny_tenant] += 1;
    end
    @(negedge clk);
    cnt.charge_valid = 1'b0;
    cnt.rd_valid = 1'b0;
    cnt.wr_valid = 1'b0;
    cnt.deny_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int random_address();
    int pick;
    int t;
    int offsets[] = '{
        'h000, 'h004, 'h008, 'h00C, 'h010, 'h014, 'h018, 'h01C, 'h020, 'h024, 'h028, 'h02C,
        'h030, 'h034, 'h040, 'h044, 'h048, 'h04C, 'h050, 'h054, 'h058, 'h05C, 'h060, 'h064,
        'h068, 'h06C, 'h070, 'h074, 'h078, 'h07C, 'h080, 'h0FC
    };
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      return 4 * $urandom_range(0, 'h13F);
    end else if (pick < 85) begin
      t = $urandom_range(0, TENANTS - 1);
      return page_base(t) + offsets[$urandom_range(0, offsets.size() - 1)];
    end else if (pick < 92) begin
      return 4 * $urandom_range('h4400, 'h7FFF);
    end else if (pick < 96) begin
      return page_base($urandom_range(0, TENANTS - 1)) + 4 * $urandom_range('h20, 'h3FF);
    end
    return $urandom_range(0, 'h1FFFF) | 1;
  endfunction

  task automatic random_traffic(input int ops);
    for (int i = 0; i < ops; i++) begin
      int addr;
      bit [31:0] data;
      bit [3:0] strb;
      bit [31:0] mask;
      bit [31:0] fixed;
      int t;
      kind_e kind;
      addr = random_address();
      data = $urandom;
      strb = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
      kind = classify(addr, mask, fixed, t);
      // Sizes change only on an empty ring, and only a few tenants are reset here
      if ((addr & 32'hFFF) == 32'h008 && t >= 0 && m_head[t] != m_tail[t]) data = $urandom;
      if (kind == K_RESET) data &= RESET_MASK_RANDOM;
      if (kind == K_TAIL || kind == K_CONS) data = $urandom_range(0, 40);
      if (((addr & 32'hFFF) == 32'h008 || (addr & 32'hFFF) == 32'h028) && t >= 0) begin
        data = $urandom_range(0, 40);
      end
      if ($urandom_range(0, 1) == 0 || ((addr & 32'hFFF) == 32'h008 && t >= 0)) begin
        if ((addr & 32'hFFF) == 32'h008 && t >= 0) axi_read(addr);
        else axi_write(addr, data, strb);
      end else begin
        axi_read(addr);
      end
      if (aw_q.size() > 6 || ar_q.size() > 6) begin
        while (aw_q.size() > 2 || ar_q.size() > 2) @(posedge clk);
      end
    end
  endtask

  task automatic write_setting(input int addr, input bit [31:0] data);
    axi_write(addr, data);
    settle_bfm();
  endtask

  task automatic read_all_tenant(input int t);
    for (int offset = 0; offset < 'h80; offset += 4) axi_read(page_base(t) + offset);
    settle_bfm();
  endtask

  // Configuration outputs against the model
  task automatic check_outputs();
    @(negedge clk);
    checks++;
    if (cfg.quantum != get('h00C)) fail("cfg.quantum");
    if (cfg.enable != get('h018)) fail("cfg.enable");
    if (ctrl.drain_req != get('h01C)) fail("ctrl.drain_req");
    if (ctrl.abort_req != get('h020)) fail("ctrl.abort_req");
    for (int t = 0; t < TENANTS; t++) begin
      bit [31:0] rate;
      rate = get('h080 + 8 * t);
      if (cfg.weight[t] != get('h040 + 4 * t)[7:0]) fail($sformatf("cfg.weight[%0d]", t));
      if (cfg.rweight[t] != get('h040 + 4 * t)[31:16]) fail($sformatf("cfg.rweight[%0d]", t));
      if (cfg.bucket[t].rate != rate[15:0] || cfg.bucket[t].limit_en != rate[31] ||
          cfg.bucket[t].depth != get('h084 + 8 * t))
        fail($sformatf("cfg.bucket[%0d]", t));
      for (int w = 0; w < WINDOWS; w++) begin
        int base;
        base = 'h100 + 64 * t + 16 * w;
        if ({cfg.window[t][w].base, 6'd0} != {get(base + 4)[7:0], get(base)[31:6], 6'd0} ||
            {cfg.window[t][w].limit, 6'd0} != {get(base + 12)[7:0], get(base + 8)[31:6], 6'd0} ||
            cfg.window[t][w].rd_en != get(base + 12)[16] ||
            cfg.window[t][w].wr_en != get(base + 12)[17])
          fail($sformatf("cfg.window[%0d][%0d]", t, w));
      end
      if (ring.base[t] != {get(page_base(t) + 4)[7:0], get(page_base(t))[31:6], 6'd0})
        fail($sformatf("ring.base[%0d]", t));
      if (!m_in_reset[t]) begin
        if (ring.head[t] != m_head[t]) fail($sformatf("ring.head[%0d]", t));
        if (ring.pending[t] != (m_tail[t] != m_head[t])) fail($sformatf("ring.pending[%0d]", t));
        if (ring.cpl_room[t] != model_room(t)) fail($sformatf("ring.cpl_room[%0d]", t));
      end
      if (irq[t] != |(m_int[t] & get(page_base(t) + 'h44)[1:0]))
        fail($sformatf("irq[%0d] is %0d", t, irq[t]));
    end
  endtask

  // Wait for tenants to leave reset, then clear them in the model
  task automatic finish_resets();
    bit [31:0] value;
    int guard;
    guard = 0;
    do begin
      unchecked_reads = 1;
      read_value('h030, value);
      guard++;
      if (guard > 100) $fatal(1, "host_if: tenant reset does not finish");
    end while (value[15:0] != 0);
    for (int t = 0; t < TENANTS; t++) if (m_in_reset[t]) model_clear(t);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic block_reset(input int cycles_low, input bit first_write = 1'b1);
    @(negedge clk);
    bfm_enable = 1'b0;
    rst_n = 1'b0;
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    mon_aw.delete();
    mon_w.delete();
    expect_q.delete();
    send_q.delete();
    accepted_q.delete();
    requested_q.delete();
    written_q.delete();
    resp_due.delete();
    resp_kind.delete();
    job_events.delete();
    for (int t = 0; t < TENANTS; t++) next_index[t] = 0;
    model_reset();
    repeat (cycles_low) begin
      @(negedge clk);
      checks++;
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        fail($sformatf("AXI4-Lite handshake signal high in block reset: %b", {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}));
      if (cpl_wr.req_valid || cpl_wr.data_valid || irq != 0) fail("output active in block reset");
    end
    // Requests wait on the bus as reset is released and must be taken at once
    axi_read('h000);
    if (first_write) begin
      axi_write('h00C, 32'h1234);
    end else begin
      axi_read('h00C);
      axi_read('h034);
    end
    valid_rate = 100;
    first_accept_cycle = -1;
    @(posedge clk);
    bfm_enable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    settle_bfm();
    checks++;
    if (first_accept_cycle != release_cycle)
      fail($sformatf("first access taken at cycle %0d, reset released at %0d",
                     first_accept_cycle, release_cycle));
    valid_rate = 70;
  endtask

  // ENGINES reads 2, and a write to it answers OKAY and changes nothing, also when a
  // read is accepted in the same cycle
  task automatic engines_test();
    bit [31:0] value;
    read_value('h034, value);
    checks++;
    if (value != MAP_ENGINES) fail($sformatf("ENGINES read 0x%08x", value));
    axi_write('h034, 32'hFFFF_FFFF);
    settle_bfm();
    axi_write('h034, $urandom, 4'($urandom));
    settle_bfm();
    valid_rate = 100;
    axi_write('h034, 32'h0000_0000);
    axi_read('h034);
    settle_bfm();
    valid_rate = 70;
    checks++;
    if (last_rdata != MAP_ENGINES || last_err) fail("ENGINES changed by a write");
    axi_read('h000);
    axi_read('h004);
    axi_read('h00C);
    settle_bfm();
    check_outputs();
  endtask

  task automatic doorbell_test(input int t, input int rounds);
    int size;
    size = $urandom_range(2, 12);
    write_setting(page_base(t) + 'h008, size);
    for (int i = 0; i < rounds; i++) begin
      int pick;
      int value;
      int free;
      free = size - 1 - tmod(m_tail[t] - m_head[t], size);
      pick = $urandom_range(0, 9);
      if (pick < 2) value = $urandom_range(size, size + 5);
      else if (pick < 4 && free < size - 1) value = tmod(m_tail[t] + free + 1, size);
      else value = tmod(m_tail[t] + $urandom_range(0, free), size);
      axi_write(page_base(t) + 'h010, value, ($urandom_range(0, 7) == 0) ? 4'b0001 : 4'hF);
      settle_bfm();
      repeat ($urandom_range(0, 3)) begin
        if (m_head[t] != m_tail[t]) begin
          fetch_take(t);
          fetch_advance(t);
        end
      end
      repeat (3) @(posedge clk);
      check_outputs();
      axi_read(page_base(t) + 'h00C);
      axi_read(page_base(t) + 'h010);
      axi_read(page_base(t) + 'h048);
      axi_read(page_base(t) + 'h070);
      settle_bfm();
    end
  endtask

  task automatic completion_round(input int tenants[$], input int records);
    int sent;
    sent = 0;
    for (int i = 0; i < records; i++) begin
      int t;
      record_t r;
      t = tenants[$urandom_range(0, tenants.size() - 1)];
      if (!model_room(t)) continue;
      fetch_take(t);
      r.tenant = t;
      r.rec = '0;
      r.rec.job_id = $urandom;
      r.rec.status = ($urandom_range(0, 4) == 0) ? status_e'($urandom_range(1, 5)) : ST_OK;
      if (r.rec.status != ST_OK) begin
        r.rec.layer = 8'($urandom_range(0, 7));
        r.rec.frame = 8'($urandom_range(0, 63));
      end
      send_q.push_back(r);
      sent++;
    end
    while (send_q.size() || accepted_q.size() || requested_q.size() || written_q.size() ||
           resp_due.size())
      @(posedge clk);
    repeat (6) @(posedge clk);
    check_outputs();
    foreach (tenants[i]) begin
      int t;
      int size;
      t = tenants[i];
      size = get(page_base(t) + 'h028);
      axi_read(page_base(t) + 'h02C);
      axi_read(page_base(t) + 'h040);
      axi_read(page_base(t) + 'h048);
      axi_read(page_base(t) + 'h068);
      axi_read(page_base(t) + 'h070);
      // Software reads some records, sometimes with a bad consumer index
      case ($urandom_range(0, 6))
        0: axi_write(page_base(t) + 'h030, $urandom_range(0, size + 2));
        1: axi_write(page_base(t) + 'h030, tmod(m_cons[t] + $urandom_range(0, 3), size));
        default: axi_write(page_base(t) + 'h030, m_prod[t]);
      endcase
      axi_read(page_base(t) + 'h030);
      axi_write(page_base(t) + 'h044, $urandom_range(0, 3));
      if ($urandom_range(0, 1) == 0) axi_write(page_base(t) + 'h040, $urandom_range(0, 3));
      if ($urandom_range(0, 1) == 0) axi_write(page_base(t) + 'h048, $urandom);
    end
    settle_bfm();
    repeat (4) @(posedge clk);
    check_outputs();
  endtask

  task automatic counter_test();
    bit [31:0] value;
    usage_events(400, 1'b1);
    usage_events(200, 1'b0);
    repeat (4) @(posedge clk);
    for (int t = 0; t < TENANTS; t++) begin
      for (int k = 0; k < 6; k++) begin
        axi_read(page_base(t) + 'h050 + 8 * k);
        axi_read(page_base(t) + 'h054 + 8 * k);
      end
    end
    settle_bfm();
    // A high word read after more traffic still returns the snapshot
    for (int t = 0; t < 4; t++) axi_read(page_base(t) + 'h050);
    settle_bfm();
    usage_events(300, 1'b1);
    for (int t = 0; t < 4; t++) axi_read(page_base(t) + 'h054);
    for (int t = 0; t < 4; t++) axi_read(page_base(t) + 'h050);
    for (int t = 0; t < 4; t++) axi_read(page_base(t) + 'h054);
    // Counter writes are ignored without error
    axi_write(page_base(2) + 'h050, 32'hFFFF_FFFF);
    axi_read(page_base(2) + 'h050);
    settle_bfm();
    // The cycle counter moves and its high word follows the low-word snapshot
    begin
      bit [31:0] first;
      read_value('h010, first);
      repeat (50) @(posedge clk);
      read_value('h010, value);
      checks++;
      if (value - first < 50) fail("CYCLES_LO does not advance");
      read_value('h014, value);
      if (value != 0) fail("CYCLES_HI not zero early on");
    end
  endtask

  task automatic drain_abort_test();
    bit [TENANTS-1:0] fetch_idle;
    bit [TENANTS-1:0] jobs_idle;
    for (int round = 0; round < 8; round++) begin
      fetch_idle = TENANTS'($urandom);
      jobs_idle = TENANTS'($urandom);
      set_idle(fetch_idle, jobs_idle);
      axi_write('h01C, $urandom);
      axi_write('h020, $urandom);
      settle_bfm();
      repeat (4) @(posedge clk);
      checks++;
      if (ctrl.hold != (get('h01C) | get('h020) | m_in_reset)) fail("ctrl.hold");
      if (ctrl.abort != (get('h020) | m_in_reset)) fail("ctrl.abort");
      axi_read('h028);
      axi_read('h02C);
      axi_read('h008);
      settle_bfm();
    end
  endtask

  task automatic reset_test();
    bit [31:0] value;
    int t;
    // Tenant with a completion write in flight: its clear waits for the response
    t = 5;
    set_idle('0, '0);
    write_setting(page_base(t) + 'h028, 8);
    write_setting(page_base(t) + 'h044, 3);
    hold_responses = 1'b1;
    begin
      record_t r;
      fetch_take(t);
      r.tenant = t;
      r.rec = '0;
      r.rec.job_id = 32'hCAFE;
      send_q.push_back(r);
    end
    while (written_q.size() == 0) @(posedge clk);
    axi_write('h024, 1 << t);
    axi_write('h024, 1 << 6);
    axi_write(page_base(t) + 'h044, 1);
    settle_bfm();
    dma_status.tenant_busy = 16'h0040;
    set_idle('1, '1);
    repeat (30) @(posedge clk);
    unchecked_reads = 1;
    read_value('h030, value);
    checks++;
    if (value[t] != 1'b1 || value[6] != 1'b1) fail("tenant left reset early");
    // RESET is on the global page, so a second one is taken, and DRAIN and ABORT stay writable
    axi_write('h024, 1 << t);
    axi_write('h01C, get('h01C) | (1 << t));
    axi_write('h020, get('h020) & ~(1 << t));
    settle_bfm();
    repeat (4) @(posedge clk);
    checks++;
    if (ctrl.hold[t] != 1'b1 || ctrl.abort[t] != 1'b1) fail("hold or abort dropped in reset");
    unchecked_reads = 1;
    read_value('h030, value);
    checks++;
    if (value[t] != 1'b1) fail("second RESET write ended the reset");
    @(negedge clk);
    dma_status.tenant_busy = '0;
    repeat (30) @(posedge clk);
    unchecked_reads = 1;
    read_value('h030, value);
    if (value[t] != 1'b1 || value[6] != 1'b0) fail("reset of idle tenant did not finish");
    m_in_reset[6] = 1'b0;
    model_clear(6);
    hold_responses = 1'b0;
    while (resp_due.size()) @(posedge clk);
    finish_resets();
    // Accesses right behind a RESET write are refused even before IN_RESET rises
    set_idle('0, '0);
    valid_rate = 100;
    ready_rate = 100;
    repeat (8) @(posedge clk);
    axi_write('h024, 1 << 7);
    axi_write(page_base(7) + 'h044, 3);
    axi_read(page_base(7) + 'h044);
    axi_write(page_base(7) + 'h008, 5);
    axi_read(page_base(7) + 'h008);
    settle_bfm();
    valid_rate = 70;
    ready_rate = 70;
    set_idle('1, '1);
    finish_resets();
    check_outputs();
    read_all_tenant(t);
    read_all_tenant(6);
    read_all_tenant(12);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    rst_n = 1'b0;
    m_fetch_idle = '0;
    m_jobs_idle = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_araddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    repeat (2) @(posedge clk);
    block_reset(5);
    $display("host_if: reset and first access done");
    engines_test();

    // Reset values of every register
    for (int addr = 0; addr < 'h500; addr += 4) axi_read(addr);
    for (int t = 0; t < TENANTS; t++) read_all_tenant(t);
    settle_bfm();
    check_outputs();

    // Random register traffic
    random_traffic(RANDOM_OPS);
    settle_bfm();
    check_outputs();
    $display("host_if: random traffic done, %0d checks", checks);

    // Tenants reset during the random traffic finish once idle
    set_idle('1, '1);
    finish_resets();
    for (int t = 12; t < TENANTS; t++) read_all_tenant(t);
    check_outputs();

    // Doorbells
    set_idle('0, '0);
    // Tenants apart from the completion tests, whose takes are never completed
    doorbell_test(0, 40);
    doorbell_test(2, 40);
    doorbell_test(3, 40);
    $display("host_if: doorbells done, %0d checks", checks);

    // Completion writer
    begin
      int tenants[$];
      tenants = '{1, 4, 7, 9, 10};
      foreach (tenants[i]) begin
        write_setting(page_base(tenants[i]) + 'h020, $urandom & 32'hFFFF_FFC0);
        write_setting(page_base(tenants[i]) + 'h024, $urandom_range(0, 255));
        write_setting(page_base(tenants[i]) + 'h028, $urandom_range(2, 9));
      end
      for (int round = 0; round < 30; round++) begin
        if (round == 10) begin
          req_ready_rate = 100;
          data_ready_rate = 100;
          max_latency = 4;
          cpl_rate = 100;
        end
        if (round == 20) begin
          req_ready_rate = 30;
          data_ready_rate = 30;
          max_latency = 80;
          cpl_rate = 50;
        end
        completion_round(tenants, 12);
      end
    end
    $display("host_if: completions done, %0d records posted, %0d checks", posted, checks);

    counter_test();
    $display("host_if: counters done, %0d checks", checks);

    // Wait-bound overrun is sticky until cleared
    @(negedge clk);
    ctrl.wait_overrun = 1'b1;
    m_wait_overrun = 1'b1;
    @(negedge clk);
    ctrl.wait_overrun = 1'b0;
    axi_read('h008);
    axi_write('h008, 32'h0);
    axi_read('h008);
    axi_write('h008, 32'h4);
    axi_read('h008);
    dma_status.quiet = 1'b0;
    settle_bfm();
    drain_abort_test();
    reset_test();
    $display("host_if: drain, abort and reset done, %0d checks", checks);

    // Block reset in the middle of traffic
    for (int round = 0; round < 4; round++) begin
      set_idle('0, '0);
      fork
        random_traffic(300);
        begin
          repeat ($urandom_range(20, 200)) @(posedge clk);
        end
      join_any
      disable fork;
      block_reset($urandom_range(1, 6));
      random_traffic(200);
      settle_bfm();
      check_outputs();
    end

    // QUANTUM and ENGINES read straight after a block reset, before any write
    block_reset(3, 1'b0);
    check_outputs();
    engines_test();
    $display("host_if: QUANTUM reset value and ENGINES checked, %0d checks", checks);

    if (errors != 0) $fatal(1, "host_if: %0d errors", errors);
    $display("PASS host_if (%0d checks, %0d responses, %0d records, %0d drops)", checks,
             responses, posted, drop_events);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "host_if: watchdog");
  end
endmodule
