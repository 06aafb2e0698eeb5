// bnp_dma against random clients, an AXI4 memory model and a reference written from
// the interface specification (splitting, firewall, buckets, busy counts, quiet period,
// memory-side reset, tenant reset)
module tb_dma;
  import bnp_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;
  localparam int PORTS = RD_CLIENTS + WR_CLIENTS;
  localparam int REGIONS = 4;
  localparam int FULL_PORT_WARM_UP = 1000;
  localparam int FULL_PORT_SPAN = 4000;
  localparam longint PAGE = 4096;
  localparam longint GRANULE = 64;

  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  // ---------------------------------------------------------------------------------
  // DUT and its connections

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst_n = 1'b0;
  logic                   axi_rst_n = 1'b0;

  logic                   m_axi_awvalid;
  logic                   m_axi_awready = 1'b0;
  logic  [  AXI_ID_W-1:0] m_axi_awid;
  logic  [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic  [ AXI_LEN_W-1:0] m_axi_awlen;
  logic  [           2:0] m_axi_awsize;
  logic  [           1:0] m_axi_awburst;
  logic  [           3:0] m_axi_awcache;
  logic  [           2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready = 1'b0;
  data_t                  m_axi_wdata;
  strb_t                  m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid = 1'b0;
  logic                   m_axi_bready;
  logic  [  AXI_ID_W-1:0] m_axi_bid = '0;
  logic  [           1:0] m_axi_bresp = '0;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready = 1'b0;
  logic  [  AXI_ID_W-1:0] m_axi_arid;
  logic  [AXI_ADDR_W-1:0] m_axi_araddr;
  logic  [ AXI_LEN_W-1:0] m_axi_arlen;
  logic  [           2:0] m_axi_arsize;
  logic  [           1:0] m_axi_arburst;
  logic  [           3:0] m_axi_arcache;
  logic  [           2:0] m_axi_arprot;
  logic                   m_axi_rvalid = 1'b0;
  logic                   m_axi_rready;
  logic  [  AXI_ID_W-1:0] m_axi_rid = '0;
  data_t                  m_axi_rdata = '0;
  logic  [           1:0] m_axi_rresp = '0;
  logic                   m_axi_rlast = 1'b0;

  bnp_cfg_if cfg ();
  bnp_dmactl_if dmactl ();
  bnp_cnt_if cnt ();
  bnp_dma_rd_if rd_port[RD_CLIENTS] ();
  bnp_dma_wr_if wr_port[WR_CLIENTS] ();

  // client side as plain arrays
  logic     rq_valid  [RD_CLIENTS];
  dma_req_t rq        [RD_CLIENTS];
  logic     rq_ready  [RD_CLIENTS];
  logic     beat_valid[RD_CLIENTS];
  data_t    beat_data [RD_CLIENTS];
  logic     beat_last [RD_CLIENTS];
  dma_err_e beat_err  [RD_CLIENTS];
  logic     wq_valid  [WR_CLIENTS];
  dma_req_t wq        [WR_CLIENTS];
  logic     wq_ready  [WR_CLIENTS];
  logic     wd_valid  [WR_CLIENTS];
  logic     wd_ready  [WR_CLIENTS];
  data_t    wd_data   [WR_CLIENTS];
  strb_t    wd_strb   [WR_CLIENTS];
  logic     wd_last   [WR_CLIENTS];
  logic     resp_valid[WR_CLIENTS];
  dma_err_e resp_err  [WR_CLIENTS];

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    assign rd_port[c].req_valid = rq_valid[c];
    assign rd_port[c].req = rq[c];
    assign rq_ready[c] = rd_port[c].req_ready;
    assign beat_valid[c] = rd_port[c].beat_valid;
    assign beat_data[c] = rd_port[c].beat_data;
    assign beat_last[c] = rd_port[c].beat_last;
    assign beat_err[c] = rd_port[c].beat_err;
  end

  for (genvar w = 0; w < WR_CLIENTS; w++) begin : g_wr
    assign wr_port[w].req_valid = wq_valid[w];
    assign wr_port[w].req = wq[w];
    assign wq_ready[w] = wr_port[w].req_ready;
    assign wr_port[w].data_valid = wd_valid[w];
    assign wd_ready[w] = wr_port[w].data_ready;
    assign wr_port[w].data = wd_data[w];
    assign wr_port[w].strb = wd_strb[w];
    assign wr_port[w].data_last = wd_last[w];
    assign resp_valid[w] = wr_port[w].resp_valid;
    assign resp_err[w] = wr_port[w].resp_err;
  end

  window_t     [     TENANTS-1:0][WINDOWS-1:0] window = '0;
  bucket_cfg_t [     TENANTS-1:0]              bucket = '0;
  logic                                        take_valid = 1'b0;
  logic        [    TENANT_W-1:0]              take_tenant = '0;
  logic        [STEP_BYTES_W-1:0]              take_bytes = '0;
  logic        [     TENANTS-1:0]              tenant_flush = '0;

  assign cfg.window = window;
  assign cfg.bucket = bucket;
  assign cfg.enable = '0;
  assign cfg.weight = '0;
  assign cfg.rweight = '0;
  assign cfg.quantum = '0;
  assign dmactl.take_valid = take_valid;
  assign dmactl.take_tenant = take_tenant;
  assign dmactl.take_bytes = take_bytes;
  assign dmactl.tenant_flush = tenant_flush;

  bnp_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_rst_n    (axi_rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .cfg          (cfg),
      .dmactl       (dmactl),
      .cnt          (cnt),
      .desc_rd      (rd_port[0]),
      .wgt_rd       (rd_port[1]),
      .bias_rd      (rd_port[2]),
      .op_rd        (rd_port[3]),
      .st_rd        (rd_port[4]),
      .st_wr        (wr_port[0]),
      .cpl_wr       (wr_port[1])
  );

  // ---------------------------------------------------------------------------------
  // Test state

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  int epoch = 0;
  longint reset_cycle = -1;
  longint release_cycle = -1;

  // knobs set by the phase sequence
  int backpressure = 30;
  int lat_min = 1;
  int lat_max = 300;
  bit traffic = 1'b0;
  int reqs_left[PORTS];
  int len_mode = 0;
  bit takes_on = 1'b1;
  bit eager = 1'b0;
  bit aligned = 1'b0;
  longint window_start = -1;
  longint window_end = -1;
  int window_ar = 0;
  int window_weight = 0;
  int window_r = 0;
  int window_w = 0;
  int reset_hold = 0;
  int ar_stall = 0;
  int aw_stall = 0;
  int orphan_ar = 0;
  int orphan_aw = 0;
  bit burst_at_release = 1'b0;
  bit burst_at_bus_reset = 1'b0;  // requests offered in the cycle before a memory-side reset
  int bus_hold = 0;
  bit bus_release_pending = 1'b0;
  longint bus_reset_edge = -1;
  int taken_at_reset = 0;
  longint bus_release_edge = -1;
  bit bus_up_before = 1'b0;
  bit ar_due_first = 1'b0;
  int flush_open[RD_CLIENTS];
  longint err_lo = -1;
  longint err_hi = -1;
  int serial_next = 0;

  // tenant reset
  int cut_tenant = -1;
  int avoid_tenant = -1;
  bit cut_start = 1'b0;
  bit cut_stop = 1'b0;
  bit cut_active = 1'b0;
  longint cut_edge = -1;
  bit cut_addr[longint];

  // coverage
  int max_reads = 0;
  int max_weight = 0;
  int max_writes = 0;
  int zero_beats = 0;
  int leftover_r = 0;
  int leftover_b = 0;
  int denied_bursts = 0;
  int bus_errors = 0;
  int edge_hits = 0;
  int requests_done = 0;
  int quiet_seen = 0;
  int flush_beats = 0;
  int flush_writes = 0;
  int first_cycle_ar = 0;
  int first_cycle_aw = 0;
  int first_cycle_due = 0;
  longint flush_time = 0;
  int cut_on_bus_rd = 0;
  int cut_on_bus_wr = 0;
  int cut_queued_rd = 0;
  int cut_queued_wr = 0;
  int cut_behind = 0;
  int cut_beats = 0;
  int cut_writes = 0;
  int cut_late_bursts = 0;
  int cut_others = 0;

  task automatic fail(input string what);
    errors++;
    $error("tb_dma cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "tb_dma: too many errors");
  endtask

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom() % 100) < unsigned'(percent);
  endfunction

  // ---------------------------------------------------------------------------------
  // Reference: splitting and firewall, from the specification in byte addresses

  typedef struct {
    longint addr;
    int beats;
    bit denied;
    bit last;
    int tenant;
    bit flushed;    // held at a memory-side reset
    bit cut;        // of a tenant in reset and not issued, or denied
    bit cut_late;   // requested while its tenant was already cut off
    int serial;
    bit head;       // at the head of its client then
    longint taken;  // cycle its request was accepted
  } burst_t;

  // window w of tenant t admits [first, last] bytes in the given direction
  function automatic bit admitted(input int tenant, input longint first, input longint last,
                                  input bit write);
    for (int w = 0; w < WINDOWS; w++) begin
      longint base = longint'(window[tenant][w].base) * GRANULE;
      longint limit = longint'(window[tenant][w].limit) * GRANULE + GRANULE - 1;
      bit en = write ? window[tenant][w].wr_en : window[tenant][w].rd_en;
      if (en && first >= base && last <= limit) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void split(input dma_req_t r, input bit write, ref burst_t out[$]);
    longint addr = longint'(r.addr);
    int left = int'(r.beats_m1) + 1;
    out.delete();
    while (left > 0) begin
      burst_t b;
      int to_page = int'((PAGE - (addr % PAGE)) / GRANULE);
      int n = left;
      if (n > AXI_MAX_BEATS) n = AXI_MAX_BEATS;
      if (n > to_page) n = to_page;
      b.addr   = addr;
      b.beats  = n;
      b.tenant = int'(r.tenant);
      b.denied = !admitted(int'(r.tenant), addr, addr + n * GRANULE - 1, write);
      left -= n;
      b.last = (left == 0);
      b.flushed = 1'b0;
      b.cut = 1'b0;
      b.cut_late = 1'b0;
      b.serial = serial_next++;
      b.head = 1'b0;
      b.taken = cycle;
      addr += n * GRANULE;
      out.push_back(b);
    end
  endfunction

  // ---------------------------------------------------------------------------------
  // Memory model

  data_t mem[longint];

  function automatic data_t mem_line(input longint granule);
    data_t d;
    if (mem.exists(granule)) return mem[granule];
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      d[i*32+:32] = 32'(granule * 2654435761) ^ 32'(i * 40503) ^ 32'(granule >> 20);
    end
    return d;
  endfunction

  function automatic logic [1:0] bus_resp(input longint addr, input int parity);
    if (addr >= err_lo && addr <= err_hi) return parity[0] ? RESP_DECERR : RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------------
  // Expectations per client

  typedef struct {
    data_t data;
    bit err;
  } rbeat_t;

  burst_t exp_ar       [RD_CLIENTS] [$];  // sent read bursts, oldest first
  burst_t exp_rd       [RD_CLIENTS] [$];  // every read burst, for the client beat order
  int     rd_beat_index[RD_CLIENTS];
  rbeat_t sent_r       [RD_CLIENTS] [$];  // beats the memory returned per ID
  int     rd_beats_owed[RD_CLIENTS];

  typedef struct {
    data_t data;
    strb_t strb;
  } wbeat_t;

  burst_t exp_aw      [WR_CLIENTS][$];
  wbeat_t exp_w       [WR_CLIENTS][$];  // beats of sent write bursts in order
  wbeat_t drive_w     [WR_CLIENTS][$];  // every data beat the client still has to send
  bit     drive_w_last[WR_CLIENTS][$];
  burst_t exp_wr      [WR_CLIENTS][$];  // every write burst, for the responses
  bit     sent_b      [WR_CLIENTS][$];

  // request accounting per tenant and job slot
  typedef struct {
    int tenant;
    int slot;
    bit slot_valid;
  } owner_t;

  owner_t rd_owner[RD_CLIENTS][$];
  owner_t wr_owner[WR_CLIENTS][$];
  int tenant_now[TENANTS];
  int tenant_before[TENANTS];
  int slot_now[JOB_SLOTS];
  int slot_before[JOB_SLOTS];

  // counters
  typedef struct {
    int tenant;
    int beats;
  } count_t;

  count_t      exp_cnt_rd [      $];
  count_t      got_cnt_rd [      $];
  count_t      exp_cnt_wr [      $];
  count_t      got_cnt_wr [      $];
  int          exp_deny   [TENANTS];
  int          got_deny   [TENANTS];
  int          deny_slack [TENANTS];  // denied writes that a memory-side reset may answer

  // token buckets
  longint      level      [TENANTS];
  bucket_cfg_t level_cfg  [TENANTS];
  longint      level_spend[TENANTS];

  // ---------------------------------------------------------------------------------
  // Memory model queues

  typedef struct {
    int id;
    longint addr;
    int len;
    int beat;
    longint due;
    int epoch;
  } axi_burst_t;

  axi_burst_t r_pending[16][$];
  axi_burst_t w_pending[$];
  axi_burst_t b_pending[16][$];
  int r_epoch_now;  // epoch of the beat on the R channel
  int b_epoch_now;
  int ar_epoch;  // epoch in which the presented address was first shown
  int aw_epoch;
  longint w_shown;  // cycle the presented write beat was first shown
  bit ar_shown;
  bit aw_shown;
  bit w_seen;

  // ---------------------------------------------------------------------------------
  // Request generation

  longint region[TENANTS];

  function automatic void new_windows(input bit open);
    for (int t = 0; t < TENANTS; t++) begin
      for (int w = 0; w < WINDOWS; w++) begin
        window[t][w] = '0;
      end
    end
    for (int t = 0; t < REGIONS; t++) begin
      // regions spread over the whole 40-bit space, 1 MB each
      region[t] = longint'(urange(1, 1 << 19) + (t << 19)) << 20;
      if (t == 3) region[t] = (longint'(1) << AXI_ADDR_W) - (longint'(1) << 20);
      for (int w = 0; w < WINDOWS; w++) begin
        longint base = region[t] / GRANULE + urange(0, 12000);
        longint size = urange(1, 4096);
        window[t][w].base  = (AXI_ADDR_W - BEAT_SHIFT)'(base);
        window[t][w].limit = (AXI_ADDR_W - BEAT_SHIFT)'(base + size - 1);
        window[t][w].rd_en = open || chance(85);
        window[t][w].wr_en = open || chance(85);
        if (open) window[t][w].limit = (AXI_ADDR_W - BEAT_SHIFT)'(base + 4095);
      end
    end
    // bus errors inside one window, so that requests reach them
    begin
      int t = urange(0, REGIONS - 1);
      int w = urange(0, WINDOWS - 1);
      err_lo = (longint'(window[t][w].base) + urange(0, 64)) * GRANULE;
      err_hi = err_lo + longint'(urange(8, 128)) * GRANULE - 1;
    end
  endfunction

  function automatic int pick_beats(input int client);
    if (client == CL_CPL && chance(90)) return 1;
    if (len_mode == 1) return chance(80) ? 256 : urange(1, 256);
    if (len_mode == 2) return AXI_MAX_BEATS;
    if (len_mode == 3) return 1;
    case (urange(
        0, 9
    ))
      0, 1, 2, 3: return urange(1, 16);
      4, 5, 6: return urange(17, 64);
      7, 8: return urange(65, 255);
      default: return 256;
    endcase
  endfunction

  function automatic dma_req_t make_req(input int client);
    dma_req_t r;
    int tenant = (chance(88) || eager) ? urange(0, REGIONS - 1) : urange(0, TENANTS - 1);
    int beats = pick_beats(client);
    int w = urange(0, WINDOWS - 1);
    longint base = longint'(window[tenant][w].base);
    longint limit = longint'(window[tenant][w].limit);
    longint granule;
    if (tenant == avoid_tenant) tenant = (tenant + 1) % REGIONS;
    base  = longint'(window[tenant][w].base);
    limit = longint'(window[tenant][w].limit);
    if (tenant >= REGIONS) begin
      granule = region[urange(0, REGIONS-1)] / GRANULE + urange(0, 12000);
    end else begin
      case (eager ? 0 : urange(
          0, 10
      ))
        0, 1, 2, 3, 4: begin
          granule = base +
              ((limit - base + 1 > beats) ? urange(0, int'(limit - base + 1 - beats)) : 0);
        end
        5, 6: begin
          // last byte exactly on the window's limit
          granule = limit - beats + 1;
          edge_hits++;
        end
        7: granule = limit - urange(0, beats);
        8: begin
          // first byte on the window's base, or one beat below it
          granule = base - urange(0, 1);
          edge_hits++;
        end
        9: begin
          // start just below a 4 KB page
          granule = ((base + urange(0, int'(limit - base))) | 63) - urange(0, 8);
        end
        default: granule = region[tenant] / GRANULE + urange(0, 12000);
      endcase
    end
    // Keep a 16-beat request in one page, so that it goes out as one full burst.
    if (aligned) begin
      granule -= granule % AXI_MAX_BEATS;
      if (granule < base) granule += AXI_MAX_BEATS;
    end
    if (granule < 0) granule = 0;
    if ((granule + beats) * GRANULE > (longint'(1) << AXI_ADDR_W)) begin
      granule = (longint'(1) << AXI_ADDR_W) / GRANULE - beats;
    end
    r.addr = AXI_ADDR_W'(granule * GRANULE);
    r.beats_m1 = AXI_LEN_W'(beats - 1);
    r.tenant = TENANT_W'(tenant);
    r.slot = SLOT_W'(urange(0, SLOTS - 1));
    r.slot_valid = chance(80);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------
  // Bookkeeping helpers

  function automatic void open_request(input dma_req_t r);
    tenant_now[r.tenant]++;
    if (r.slot_valid) slot_now[job_slot(r.tenant, r.slot)]++;
  endfunction

  function automatic void close_request(input owner_t o);
    tenant_now[o.tenant]--;
    if (o.slot_valid) slot_now[job_slot(TENANT_W'(o.tenant), SLOT_W'(o.slot))]--;
  endfunction

  function automatic owner_t owner_of(input dma_req_t r);
    owner_t o;
    o.tenant = int'(r.tenant);
    o.slot = int'(r.slot);
    o.slot_valid = r.slot_valid;
    return o;
  endfunction

  // A request taken at the first edge of a memory-side reset was made before it, so the
  // reset answers it with the others as bus errors and it never reaches the bus.
  function automatic void accept_read(input int c, input dma_req_t r);
    burst_t bursts[$];
    bit at_reset = (cycle == bus_reset_edge);
    split(r, 1'b0, bursts);
    foreach (bursts[i]) begin
      if (cut_active && bursts[i].tenant == cut_tenant) begin
        bursts[i].cut = 1'b1;
        bursts[i].cut_late = 1'b1;
        cut_late_bursts++;
        cut_addr[bursts[i].addr] = 1'b1;
        exp_rd[c].push_back(bursts[i]);
        continue;
      end
      bursts[i].flushed = at_reset;
      exp_rd[c].push_back(bursts[i]);
      if (bursts[i].denied) begin
        exp_deny[bursts[i].tenant]++;
        denied_bursts++;
      end else if (!at_reset) begin
        exp_ar[c].push_back(bursts[i]);
      end
    end
    if (at_reset) begin
      flush_open[c]++;
      taken_at_reset++;
    end
    rd_owner[c].push_back(owner_of(r));
    open_request(r);
  endfunction

  function automatic void accept_write(input int w, input dma_req_t r);
    burst_t bursts[$];
    bit at_reset = (cycle == bus_reset_edge);
    split(r, 1'b1, bursts);
    foreach (bursts[i]) begin
      automatic bit late = cut_active && bursts[i].tenant == cut_tenant;
      if (late) begin
        bursts[i].cut = 1'b1;
        bursts[i].cut_late = 1'b1;
        cut_late_bursts++;
      end
      bursts[i].flushed = at_reset;
      exp_wr[w].push_back(bursts[i]);
      for (int k = 0; k < bursts[i].beats; k++) begin
        wbeat_t b;
        for (int j = 0; j < AXI_DATA_W / 32; j++) b.data[j*32+:32] = $urandom();
        b.strb = chance(60) ? '1 : {$urandom(), $urandom()};
        drive_w[w].push_back(b);
        drive_w_last[w].push_back(bursts[i].last && k == bursts[i].beats - 1);
        if (!bursts[i].denied && !late && !at_reset) exp_w[w].push_back(b);
      end
      if (late) begin
        cut_addr[bursts[i].addr] = 1'b1;
      end else if (bursts[i].denied) begin
        exp_deny[bursts[i].tenant]++;
        denied_bursts++;
      end else if (!at_reset) begin
        exp_aw[w].push_back(bursts[i]);
      end
    end
    if (at_reset) taken_at_reset++;
    wr_owner[w].push_back(owner_of(r));
    open_request(r);
  endfunction

  // everything of the block is dropped at a block reset
  function automatic void flush_clients();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      exp_ar[c].delete();
      exp_rd[c].delete();
      sent_r[c].delete();
      rd_owner[c].delete();
      rd_beat_index[c] = 0;
      rd_beats_owed[c] = 0;
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      exp_aw[w].delete();
      exp_w[w].delete();
      drive_w[w].delete();
      drive_w_last[w].delete();
      exp_wr[w].delete();
      sent_b[w].delete();
      wr_owner[w].delete();
    end
    for (int t = 0; t < TENANTS; t++) begin
      tenant_now[t] = 0;
      tenant_before[t] = 0;
      exp_deny[t] = 0;
      got_deny[t] = 0;
      deny_slack[t] = 0;
    end
    for (int js = 0; js < JOB_SLOTS; js++) begin
      slot_now[js] = 0;
      slot_before[js] = 0;
    end
    exp_cnt_rd.delete();
    got_cnt_rd.delete();
    exp_cnt_wr.delete();
    got_cnt_wr.delete();
  endfunction

  // The memory drops everything at a memory-side reset, and every burst the clients
  // are still owed is marked to come back as a bus error.
  function automatic void memory_reset();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      foreach (exp_rd[c][i]) begin
        exp_rd[c][i].flushed = 1'b1;
        exp_rd[c][i].head = (i == 0);
      end
      exp_ar[c].delete();
      flush_open[c] = rd_owner[c].size();
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      foreach (exp_wr[w][i]) exp_wr[w][i].flushed = 1'b1;
      exp_aw[w].delete();
      exp_w[w].delete();
    end
    for (int id = 0; id < 16; id++) begin
      r_pending[id].delete();
      b_pending[id].delete();
    end
    w_pending.delete();
    w_expect.delete();
    w_has_data.delete();
    ar_shown = 1'b0;
    aw_shown = 1'b0;
    w_seen = 1'b0;
    reads_out = 0;
    weight_out = 0;
    writes_out = 0;
  endfunction

  // At a tenant cut every burst of the tenant not presented on the master by now is
  // never issued. Its reads come back as bus error beats and its writes are dropped.
  task automatic apply_cut();
    bit dropped[int];
    for (int c = 0; c < RD_CLIENTS; c++) begin
      burst_t keep[$];
      foreach (exp_ar[c][i]) begin
        if (exp_ar[c][i].tenant == cut_tenant && !(i == 0 && ar_shown && int'(m_axi_arid) == c)) begin
          dropped[exp_ar[c][i].serial] = 1'b1;
          cut_addr[exp_ar[c][i].addr] = 1'b1;
          cut_queued_rd++;
          if (keep.size() != 0) cut_behind++;
        end else begin
          keep.push_back(exp_ar[c][i]);
        end
      end
      exp_ar[c] = keep;
      foreach (exp_rd[c][i]) begin
        if (exp_rd[c][i].tenant == cut_tenant) begin
          if (exp_rd[c][i].denied || dropped.exists(exp_rd[c][i].serial)) begin
            exp_rd[c][i].cut  = 1'b1;
            exp_rd[c][i].head = (i == 0);
          end else begin
            cut_on_bus_rd++;
          end
        end
      end
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      burst_t keep[$];
      wbeat_t beats[$];
      int k = 0;
      foreach (exp_aw[w][i]) begin
        automatic bit kept = !(exp_aw[w][i].tenant == cut_tenant &&
                               !(i == 0 && aw_shown && int'(m_axi_awid) == CL_STATE_WR + w));
        for (int j = 0; j < exp_aw[w][i].beats; j++) begin
          if (k >= exp_w[w].size()) fail("write data model ran dry at the cut");
          else if (kept) beats.push_back(exp_w[w][k]);
          k++;
        end
        if (kept) begin
          keep.push_back(exp_aw[w][i]);
        end else begin
          dropped[exp_aw[w][i].serial] = 1'b1;
          cut_addr[exp_aw[w][i].addr] = 1'b1;
          cut_queued_wr++;
          if (keep.size() != 0) cut_behind++;
        end
      end
      if (k != exp_w[w].size()) fail("write data model out of step at the cut");
      exp_aw[w] = keep;
      exp_w[w]  = beats;
      foreach (exp_wr[w][i]) begin
        if (exp_wr[w][i].tenant == cut_tenant) begin
          if (exp_wr[w][i].denied || dropped.exists(exp_wr[w][i].serial)) exp_wr[w][i].cut = 1'b1;
          else cut_on_bus_wr++;
        end
      end
    end
    cut_active = 1'b1;
  endtask

  function automatic bit tenant_pending(input int t);
    if (tenant_now[t] != 0) return 1'b1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if ((rq_valid[c] && int'(rq[c].tenant) == t) || (next_rd_ok[c] && int'(next_rd[c].tenant) == t))
        return 1'b1;
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      if ((wq_valid[w] && int'(wq[w].tenant) == t) || (next_wr_ok[w] && int'(next_wr[w].tenant) == t))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int queued_of(input int t);
    int n = 0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int i = 1; i < exp_ar[c].size(); i++) begin
        if (exp_ar[c][i].tenant == t && exp_ar[c][0].tenant != t) n++;
      end
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      for (int i = 1; i < exp_aw[w].size(); i++) begin
        if (exp_aw[w][i].tenant == t && exp_aw[w][0].tenant != t) n++;
      end
    end
    return n;
  endfunction

  // reads of tenant t accepted on the bus and not yet answered
  function automatic int on_bus_rd(input int t);
    int n = 0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      bit queued[int];
      foreach (exp_ar[c][i]) queued[exp_ar[c][i].serial] = 1'b1;
      foreach (exp_rd[c][i]) begin
        if (exp_rd[c][i].tenant == t && !exp_rd[c][i].denied && !exp_rd[c][i].cut &&
            !exp_rd[c][i].flushed && !queued.exists(exp_rd[c][i].serial)) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  // writes of tenant t accepted on the bus and not yet answered
  function automatic int on_bus_wr(input int t);
    int n = 0;
    for (int w = 0; w < WR_CLIENTS; w++) begin
      bit queued[int];
      foreach (exp_aw[w][i]) queued[exp_aw[w][i].serial] = 1'b1;
      foreach (exp_wr[w][i]) begin
        if (exp_wr[w][i].tenant == t && !exp_wr[w][i].denied && !exp_wr[w][i].cut &&
            !exp_wr[w][i].flushed && !queued.exists(exp_wr[w][i].serial)) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  function automatic bit clients_idle();
    for (int t = 0; t < TENANTS; t++) if (tenant_now[t] != 0) return 1'b0;
    for (int c = 0; c < RD_CLIENTS; c++) if (rq_valid[c]) return 1'b0;
    for (int w = 0; w < WR_CLIENTS; w++) if (wq_valid[w] || drive_w[w].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit memory_idle();
    if (m_axi_rvalid || m_axi_bvalid || w_pending.size() != 0) return 1'b0;
    for (int id = 0; id < 16; id++) begin
      if (r_pending[id].size() != 0 || b_pending[id].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------
  // Per-cycle checks and drivers. Everything is sampled at the clock edge and driven
  // with nonblocking assignments, so the order below is the order of the cycle.

  bit       rst_n_before = 1'b0;
  bit       release_pending = 1'b0;
  bit       reset_axi_too = 1'b1;
  bit       release_with_bus = 1'b1;
  int       reads_out = 0;
  int       weight_out = 0;
  int       writes_out = 0;
  wbeat_t   w_expect               [         $];
  bit       w_has_data             [         $];
  dma_req_t next_rd                [RD_CLIENTS];
  bit       next_rd_ok             [RD_CLIENTS];
  dma_req_t next_wr                [WR_CLIENTS];
  bit       next_wr_ok             [WR_CLIENTS];
  bit       wd_shown               [WR_CLIENTS];

  function automatic int cap_beats(input int c);
    return (c == CL_WEIGHT) ? WBUF_BEATS : 1024;
  endfunction

  always @(posedge clk) begin
    longint charge          [TENANTS];
    bit     ar_new;
    bit     aw_new;
    bit     in_quiet_window;

    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "tb_dma: watchdog at cycle %0d", cycle);
    foreach (charge[t]) charge[t] = 0;
    in_quiet_window = (release_cycle >= 0) && !release_with_bus && (cycle >= release_cycle) &&
        (cycle < release_cycle + QUIET_CYCLES);

    // Outputs are unknown before the first edge of the power-up reset.
    if (cycle > 1) begin : monitors

      // -------- memory-side reset alone
      if (rst_n && !axi_rst_n && bus_up_before) begin
        bus_reset_edge = cycle;
        memory_reset();
      end
      if (!axi_rst_n && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready ||
                         m_axi_bready)) begin
        fail("valid or ready on the master in a memory-side reset");
      end
      if (bus_reset_edge >= 0 && cycle == bus_reset_edge + 2048) begin
        foreach (flush_open[c]) begin
          if (flush_open[c] != 0) begin
            fail($sformatf("client %0d: %0d reads unanswered 2048 cycles after a memory-side reset",
                           c, flush_open[c]));
          end
        end
      end

      // A burst that waited at its client's head through the reset must be presented in
      // the first cycle after release, which is sampled at the next edge.
      if (rst_n && axi_rst_n && !bus_up_before && bus_reset_edge > bus_release_edge) begin
        bus_release_edge = cycle;
        ar_due_first = 1'b0;
        for (int c = 0; c < RD_CLIENTS; c++) begin
          if (exp_rd[c].size() != 0 && !exp_rd[c][0].denied && !exp_rd[c][0].flushed &&
              exp_rd[c][0].taken + 8 <= cycle) begin
            ar_due_first = 1'b1;
          end
        end
      end
      if (bus_release_edge >= 0 && cycle == bus_release_edge + 1) begin
        if (m_axi_arvalid) first_cycle_ar++;
        if (ar_due_first) first_cycle_due++;
        if (m_axi_awvalid) first_cycle_aw++;
        if (ar_due_first && !m_axi_arvalid) begin
          fail("no read address in the first cycle after a memory-side reset");
        end
      end

      // -------- port rules
      if (m_axi_rready !== (rst_n && axi_rst_n) || m_axi_bready !== (rst_n && axi_rst_n)) begin
        fail("RREADY/BREADY differ from the resets");
      end
      if (m_axi_arvalid && (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 ||
                          m_axi_arcache != 4'b0011 || m_axi_arprot != 3'd0)) begin
        fail("read address attributes");
      end
      if (m_axi_awvalid && (m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01 ||
                          m_axi_awcache != 4'b0011 || m_axi_awprot != 3'd0)) begin
        fail("write address attributes");
      end
      if (in_quiet_window) begin
        quiet_seen++;
        if (!dmactl.quiet) fail("quiet low inside the quiet period");
      end
      if (release_cycle >= 0 && cycle == release_cycle + QUIET_CYCLES + 2000 && dmactl.quiet) begin
        fail("quiet period did not end");
      end
      if (release_cycle >= 0 && release_with_bus && cycle == release_cycle + 2 && dmactl.quiet) begin
        fail("quiet period after a reset that included the bus stage");
      end

      // -------- token buckets, once the power-up reset has cleared the block
      for (int t = 0; t < TENANTS; t++) begin
        if (dmactl.bucket_ok[t] !== (level[t] >= 0)) begin
          fail($sformatf("bucket_ok[%0d]=%0d, model level %0d", t, dmactl.bucket_ok[t], level[t]));
        end
      end

      // -------- busy counts
      if (rst_n) begin
        for (int t = 0; t < TENANTS; t++) begin
          if (tenant_now[t] > 0 && !dmactl.tenant_busy[t])
            fail($sformatf("tenant_busy[%0d] low", t));
          if (tenant_now[t] == 0 && tenant_before[t] == 0 && dmactl.tenant_busy[t]) begin
            fail($sformatf("tenant_busy[%0d] high with nothing open", t));
          end
        end
        for (int js = 0; js < JOB_SLOTS; js++) begin
          if (slot_now[js] > 0 && !dmactl.slot_busy[js]) fail($sformatf("slot_busy[%0d] low", js));
          if (slot_now[js] == 0 && slot_before[js] == 0 && dmactl.slot_busy[js]) begin
            fail($sformatf("slot_busy[%0d] high with nothing open", js));
          end
        end
      end
      tenant_before = tenant_now;
      slot_before   = slot_now;

      if (cycle >= window_start && cycle < window_end) begin
        if (m_axi_arvalid && m_axi_arready) window_ar++;
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == CL_WEIGHT) window_weight++;
        if (m_axi_rvalid && m_axi_rready) window_r++;
        if (m_axi_wvalid && m_axi_wready) window_w++;
      end

      // -------- read address channel
      ar_new = m_axi_arvalid && !ar_shown;
      if (ar_new) begin
        ar_epoch = epoch;
        if (cut_active) cut_others++;
        if (in_quiet_window) fail("read address issued in the quiet period");
        if (m_axi_arid >= RD_CLIENTS) begin
          fail($sformatf("read ID %0d", m_axi_arid));
        end else if (exp_ar[m_axi_arid].size() == 0) begin
          fail($sformatf("read burst of ID %0d not expected", m_axi_arid));
        end else begin
          count_t e;
          e.tenant = exp_ar[m_axi_arid][0].tenant;
          e.beats  = int'(m_axi_arlen) + 1;
          exp_cnt_rd.push_back(e);
          if (m_axi_arid == CL_DESC) charge[e.tenant] += longint'(e.beats) * GRANULE * 256;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        axi_burst_t b;
        b.id = int'(m_axi_arid);
        b.addr = longint'(m_axi_araddr);
        b.len = int'(m_axi_arlen);
        b.beat = 0;
        b.due = cycle + urange(lat_min, lat_max);
        b.epoch = ar_epoch;
        if (ar_epoch == epoch && b.id < RD_CLIENTS && exp_ar[b.id].size() != 0) begin
          automatic burst_t e = exp_ar[b.id].pop_front();
          if (cut_active && cut_addr.exists(b.addr) && (e.addr != b.addr || e.beats != b.len + 1)) begin
            fail($sformatf("read burst at %h of tenant %0d issued after its cut", b.addr, cut_tenant));
          end else if (e.addr != b.addr || e.beats != b.len + 1) begin
            fail($sformatf(
                 "read burst ID %0d: %h+%0d, expected %h+%0d",
                 b.id,
                 b.addr,
                 b.len + 1,
                 e.addr,
                 e.beats
                 ));
          end
          reads_out++;
          if (b.id == CL_WEIGHT) weight_out++;
          if (reads_out > AXI_MAX_READS) fail("more than 32 reads outstanding");
          if (reads_out > max_reads) max_reads = reads_out;
          if (weight_out > max_weight) max_weight = weight_out;
        end
        if (ar_epoch != epoch) orphan_ar++;
        r_pending[b.id].push_back(b);
      end
      ar_shown = m_axi_arvalid && !m_axi_arready;

      // -------- write data, before this cycle's address
      if (m_axi_wvalid && w_pending.size() == 0) fail("write data ahead of its address");
      if (m_axi_wvalid && m_axi_wready && w_pending.size() != 0) begin
        automatic longint shown = w_seen ? w_shown : cycle;
        wbeat_t e;
        automatic bit have = w_has_data[0];
        automatic longint granule = w_pending[0].addr / GRANULE + w_pending[0].beat;
        automatic data_t line = mem_line(granule);
        if (have) e = w_expect.pop_front();
        if (w_pending[0].epoch == epoch) begin
          if (!have || m_axi_wdata != e.data || m_axi_wstrb != e.strb) begin
            fail($sformatf(
                 "write beat %0d of ID %0d at %h differs",
                 w_pending[0].beat,
                 w_pending[0].id,
                 w_pending[0].addr
                 ));
          end
        end else if (shown > reset_cycle) begin
          if (m_axi_wstrb != '0) fail("owed write beat after a block reset has strobes");
          zero_beats++;
        end else if (have && (m_axi_wdata != e.data || m_axi_wstrb != e.strb)) begin
          fail("write beat shown before the reset differs");
        end
        if (m_axi_wlast != (w_pending[0].beat == w_pending[0].len)) fail("WLAST out of place");
        for (int i = 0; i < AXI_STRB_W; i++) begin
          if (m_axi_wstrb[i]) line[i*8+:8] = m_axi_wdata[i*8+:8];
        end
        mem[granule] = line;
        w_pending[0].beat++;
        if (w_pending[0].beat > w_pending[0].len) begin
          automatic axi_burst_t b = w_pending.pop_front();
          void'(w_has_data.pop_front());
          b.due = cycle + urange(lat_min, lat_max);
          b_pending[b.id].push_back(b);
        end
      end
      if (m_axi_wvalid && !w_seen) w_shown = cycle;
      w_seen = m_axi_wvalid && !m_axi_wready;

      // -------- write address channel
      aw_new = m_axi_awvalid && !aw_shown;
      if (aw_new) begin
        automatic int w = int'(m_axi_awid) - CL_STATE_WR;
        aw_epoch = epoch;
        if (cut_active) cut_others++;
        if (in_quiet_window) fail("write address issued in the quiet period");
        if (w < 0 || w >= WR_CLIENTS) begin
          fail($sformatf("write ID %0d", m_axi_awid));
        end else if (exp_aw[w].size() == 0) begin
          fail($sformatf("write burst of ID %0d not expected", m_axi_awid));
        end else begin
          count_t e;
          e.tenant = exp_aw[w][0].tenant;
          e.beats  = int'(m_axi_awlen) + 1;
          exp_cnt_wr.push_back(e);
          if (m_axi_awid == CL_CPL) charge[e.tenant] += longint'(e.beats) * GRANULE * 256;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        axi_burst_t   b;
        automatic int w = int'(m_axi_awid) - CL_STATE_WR;
        automatic bit have = 1'b0;
        b.id = int'(m_axi_awid);
        b.addr = longint'(m_axi_awaddr);
        b.len = int'(m_axi_awlen);
        b.beat = 0;
        b.due = 0;
        b.epoch = aw_epoch;
        if (aw_epoch == epoch && w >= 0 && w < WR_CLIENTS && exp_aw[w].size() != 0) begin
          automatic burst_t e = exp_aw[w].pop_front();
          if (cut_active && cut_addr.exists(b.addr) && (e.addr != b.addr || e.beats != b.len + 1)) begin
            fail($sformatf("write burst at %h of tenant %0d issued after its cut", b.addr, cut_tenant));
          end else if (e.addr != b.addr || e.beats != b.len + 1) begin
            fail($sformatf(
                 "write burst ID %0d: %h+%0d, expected %h+%0d",
                 b.id,
                 b.addr,
                 b.len + 1,
                 e.addr,
                 e.beats
                 ));
          end
          for (int k = 0; k <= b.len; k++) begin
            if (exp_w[w].size() == 0) fail("write data model ran dry");
            else w_expect.push_back(exp_w[w].pop_front());
          end
          have = 1'b1;
          writes_out++;
          if (writes_out > AXI_MAX_WRITES) fail("more than 16 writes outstanding");
          if (writes_out > max_writes) max_writes = writes_out;
        end
        if (aw_epoch != epoch) orphan_aw++;
        w_pending.push_back(b);
        w_has_data.push_back(have);
      end
      aw_shown = m_axi_awvalid && !m_axi_awready;

      // -------- tenant cut, seen on the bus from the edge after it is driven
      if (cycle == cut_edge + 1) apply_cut();

      // -------- read data from the memory
      if (m_axi_rvalid && m_axi_rready) begin
        automatic int id = int'(m_axi_rid);
        if (r_pending[id][0].epoch == epoch) begin
          rbeat_t s;
          s.data = m_axi_rdata;
          s.err  = (m_axi_rresp != RESP_OKAY);
          if (id < RD_CLIENTS) sent_r[id].push_back(s);
          if (m_axi_rlast) begin
            reads_out--;
            if (id == CL_WEIGHT) weight_out--;
          end
        end else begin
          leftover_r++;
        end
        r_pending[id][0].beat++;
        if (m_axi_rlast) void'(r_pending[id].pop_front());
      end

      // -------- write responses from the memory
      if (m_axi_bvalid && m_axi_bready) begin
        automatic int id = int'(m_axi_bid);
        automatic axi_burst_t b = b_pending[id].pop_front();
        if (id < CL_STATE_WR || id > CL_CPL) begin
          fail($sformatf("write response of ID %0d", id));
        end else if (b.epoch == epoch) begin
          sent_b[id-CL_STATE_WR].push_back(m_axi_bresp != RESP_OKAY);
          writes_out--;
        end else begin
          leftover_b++;
        end
      end

      // -------- read beats at the clients
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (beat_valid[c]) begin
          if (exp_rd[c].size() == 0) begin
            fail($sformatf("client %0d got a beat it did not ask for", c));
          end else begin
            automatic burst_t b = exp_rd[c][0];
            automatic bit last = b.last && (rd_beat_index[c] == b.beats - 1);
            if (b.cut) begin
              // a denied burst already refused at the head keeps its window error
              if (!(beat_err[c] == DE_BUS ||
                    (b.denied && b.head && !b.cut_late && beat_err[c] == DE_WINDOW))) begin
                fail($sformatf("client %0d: beat err %0d for a burst of a tenant in reset", c,
                               beat_err[c]));
              end
              if (beat_data[c] != '0) fail($sformatf("client %0d: cut beat with data", c));
              if (b.denied && !b.cut_late && rd_beat_index[c] == 0 && beat_err[c] == DE_BUS) begin
                exp_deny[b.tenant]--;
              end
              cut_beats++;
            end else if (b.flushed && (b.denied || sent_r[c].size() == 0)) begin
              // answered by the memory-side reset, except a denied burst already playing
              if (!(beat_err[c] == DE_BUS || (b.denied && b.head && beat_err[c] == DE_WINDOW))) begin
                fail($sformatf("client %0d: beat err %0d after a memory-side reset", c,
                               beat_err[c]));
              end
              if (beat_data[c] != '0) fail($sformatf("client %0d: error beat with data", c));
              if (b.denied && rd_beat_index[c] == 0 && beat_err[c] == DE_BUS) begin
                exp_deny[b.tenant]--;
              end
              flush_beats++;
            end else if (b.denied) begin
              if (beat_err[c] != DE_WINDOW)
                fail($sformatf("client %0d: denied beat err %0d", c, beat_err[c]));
            end else if (sent_r[c].size() == 0) begin
              fail($sformatf("client %0d: beat before the memory sent it", c));
            end else begin
              automatic rbeat_t s = sent_r[c].pop_front();
              if (beat_data[c] != s.data) fail($sformatf("client %0d: read data differs", c));
              if (beat_err[c] != (s.err ? DE_BUS : DE_OK)) begin
                fail($sformatf("client %0d: beat err %0d, memory err %0d", c, beat_err[c], s.err));
              end
              if (s.err) bus_errors++;
            end
            if (in_quiet_window && beat_err[c] != DE_WINDOW) fail("bus beat in the quiet period");
            if (beat_last[c] != last)
              fail($sformatf("client %0d: beat_last %0d, expected %0d", c, beat_last[c], last));
            rd_beat_index[c]++;
            rd_beats_owed[c]--;
            if (rd_beat_index[c] == b.beats) begin
              rd_beat_index[c] = 0;
              void'(exp_rd[c].pop_front());
              if (b.last) begin
                close_request(rd_owner[c].pop_front());
                if (flush_open[c] > 0) begin
                  flush_open[c]--;
                  if (cycle - bus_reset_edge > flush_time) flush_time = cycle - bus_reset_edge;
                end
                requests_done++;
              end
            end
          end
        end
      end

      // -------- write responses at the clients
      for (int w = 0; w < WR_CLIENTS; w++) begin
        if (resp_valid[w]) begin
          automatic dma_err_e worst = DE_OK;
          automatic dma_err_e worst_flushed = DE_OK;
          automatic bit ok = 1'b1;
          automatic bit done = 1'b0;
          automatic bit flushed = 1'b0;
          while (!done && exp_wr[w].size() != 0) begin
            automatic burst_t   b = exp_wr[w].pop_front();
            automatic dma_err_e e = DE_OK;
            automatic dma_err_e e_flushed = DE_OK;
            if (b.denied && b.cut_late) begin
              e = DE_BUS;
              e_flushed = DE_BUS;
            end else if (b.denied) begin
              // refused before a reset, or dropped by it
              e = DE_WINDOW;
              e_flushed = (b.flushed || b.cut) ? DE_BUS : DE_WINDOW;
              if (b.flushed || b.cut) deny_slack[b.tenant]++;
            end else if (b.cut) begin
              e = DE_BUS;
              e_flushed = DE_BUS;
              cut_writes++;
            end else if (sent_b[w].size() != 0) begin
              if (sent_b[w].pop_front()) begin
                e = DE_BUS;
                bus_errors++;
              end
              e_flushed = e;
            end else if (b.flushed) begin
              e = DE_BUS;
              e_flushed = DE_BUS;
            end else begin
              ok = 1'b0;
            end
            if (e > worst) worst = e;
            if (e_flushed > worst_flushed) worst_flushed = e_flushed;
            flushed |= b.flushed;
            done = b.last;
          end
          if (flushed) flush_writes++;
          if (!done || !ok) fail($sformatf("write client %0d: response ahead of its bursts", w));
          else if (resp_err[w] != worst && resp_err[w] != worst_flushed) begin
            fail($sformatf("write client %0d: resp_err %0d, expected %0d", w, resp_err[w], worst));
          end
          if (wr_owner[w].size() != 0) close_request(wr_owner[w].pop_front());
          requests_done++;
        end
      end

      // -------- client requests and write data accepted
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rst_n && rq_valid[c] && rq_ready[c]) begin
          accept_read(c, rq[c]);
          rd_beats_owed[c] += int'(rq[c].beats_m1) + 1;
        end
      end
      for (int w = 0; w < WR_CLIENTS; w++) begin
        if (rst_n && wq_valid[w] && wq_ready[w]) accept_write(w, wq[w]);
        if (rst_n && wd_valid[w] && wd_ready[w]) begin
          void'(drive_w[w].pop_front());
          void'(drive_w_last[w].pop_front());
        end
      end

      // -------- counter events
      if (cnt.rd_valid) begin
        count_t g;
        g.tenant = int'(cnt.rd_tenant);
        g.beats  = int'(cnt.rd_beats);
        got_cnt_rd.push_back(g);
      end
      if (cnt.wr_valid) begin
        count_t g;
        g.tenant = int'(cnt.wr_tenant);
        g.beats  = int'(cnt.wr_beats);
        got_cnt_wr.push_back(g);
      end
      if (cnt.deny_valid) got_deny[cnt.deny_tenant]++;
      while (exp_cnt_rd.size() != 0 && got_cnt_rd.size() != 0) begin
        automatic count_t e = exp_cnt_rd.pop_front();
        automatic count_t g = got_cnt_rd.pop_front();
        if (e.tenant != g.tenant || e.beats != g.beats)
          fail($sformatf(
               "read count event %0d/%0d, expected %0d/%0d", g.tenant, g.beats, e.tenant, e.beats));
      end
      while (exp_cnt_wr.size() != 0 && got_cnt_wr.size() != 0) begin
        automatic count_t e = exp_cnt_wr.pop_front();
        automatic count_t g = got_cnt_wr.pop_front();
        if (e.tenant != g.tenant || e.beats != g.beats)
          fail($sformatf(
               "write count event %0d/%0d, expected %0d/%0d", g.tenant, g.beats, e.tenant, e.beats
               ));
      end
      if (exp_cnt_rd.size() > 2 || got_cnt_rd.size() > 2 || exp_cnt_wr.size() > 2 || got_cnt_wr.size() > 2) begin
        fail("counter events and bursts on the bus drift apart");
      end

      // -------- token bucket model: refill to the cap, then spend what came a cycle ago
      for (int t = 0; t < TENANTS; t++) begin
        if (!rst_n) begin
          level[t] = 0;
          level_cfg[t] = '0;
          level_spend[t] = 0;
        end else begin
          automatic longint cap = longint'(level_cfg[t].depth) * 256;
          automatic longint fill = level[t] + longint'(level_cfg[t].rate);
          if (!level_cfg[t].limit_en) level[t] = cap;
          else level[t] = ((fill < cap) ? fill : cap) - level_spend[t];
          level_cfg[t]   = bucket[t];
          level_spend[t] = charge[t];
          if (take_valid && int'(take_tenant) == t) level_spend[t] += longint'(take_bytes) * 256;
        end
      end

    end : monitors

    // -------- block reset
    if (!rst_n && rst_n_before) begin
      reset_cycle = cycle;
      epoch++;
      flush_clients();
      reads_out  = 0;
      weight_out = 0;
      writes_out = 0;
    end
    rst_n_before = rst_n;
    bus_up_before = axi_rst_n;

    // =====================================================================================
    // drive the next cycle

    // resets
    if (reset_hold > 0) begin
      rst_n <= 1'b0;
      if (reset_axi_too) axi_rst_n <= 1'b0;
      reset_hold--;
      if (reset_hold == 0) release_pending = 1'b1;
    end else if (release_pending) begin
      rst_n <= 1'b1;
      axi_rst_n <= 1'b1;
      release_with_bus = reset_axi_too;
      release_pending = 1'b0;
      release_cycle   = cycle + 1;
    end
    if (bus_hold > 0) begin
      axi_rst_n <= 1'b0;
      bus_hold--;
      if (bus_hold == 0) bus_release_pending = 1'b1;
    end else if (bus_release_pending) begin
      axi_rst_n <= 1'b1;
      bus_release_pending = 1'b0;
    end

    // tenant cut
    if (cut_start) begin
      tenant_flush[cut_tenant] <= 1'b1;
      cut_edge  = cycle;
      cut_start = 1'b0;
    end
    if (cut_stop) begin
      tenant_flush <= '0;
      cut_active = 1'b0;
      cut_stop = 1'b0;
    end

    // memory handshakes
    m_axi_arready <= (ar_stall == 0) && !chance(backpressure);
    m_axi_awready <= (aw_stall == 0) && !chance(backpressure);
    if (ar_stall > 0) ar_stall--;
    if (aw_stall > 0) aw_stall--;
    m_axi_wready <= !chance(backpressure);

    // the memory answers nothing in its own reset
    if (!axi_rst_n) begin
      m_axi_rvalid <= 1'b0;
    end else if (!(m_axi_rvalid && !m_axi_rready)) begin
      automatic int ready_ids[$];
      for (int id = 0; id < 16; id++) begin
        if (r_pending[id].size() != 0 && r_pending[id][0].due <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0 && !chance(backpressure)) begin
        automatic int id = ready_ids[urange(0, ready_ids.size()-1)];
        automatic axi_burst_t b = r_pending[id][0];
        automatic longint addr = b.addr + longint'(b.beat) * GRANULE;
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= AXI_ID_W'(id);
        m_axi_rdata  <= mem_line(addr / GRANULE);
        m_axi_rresp  <= bus_resp(addr, b.beat);
        m_axi_rlast  <= (b.beat == b.len);
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end

    if (!axi_rst_n) begin
      m_axi_bvalid <= 1'b0;
    end else if (!(m_axi_bvalid && !m_axi_bready)) begin
      automatic int ready_ids[$];
      for (int id = 0; id < 16; id++) begin
        if (b_pending[id].size() != 0 && b_pending[id][0].due <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0 && !chance(backpressure)) begin
        automatic int id = ready_ids[urange(0, ready_ids.size()-1)];
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= AXI_ID_W'(id);
        m_axi_bresp  <= bus_resp(b_pending[id][0].addr, id);
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end

    // clients
    for (int c = 0; c < RD_CLIENTS; c++) begin
      automatic bit held = rq_valid[c] && rst_n && !rq_ready[c];
      if (!rst_n && !release_cycle_next()) begin
        rq_valid[c] <= 1'b0;
        next_rd_ok[c] = 1'b0;
      end else if (!held) begin
        if (!next_rd_ok[c] && traffic && reqs_left[c] > 0) begin
          next_rd[c] = make_req(c);
          next_rd_ok[c] = 1'b1;
          reqs_left[c]--;
        end
        if (next_rd_ok[c] && (burst_at_release || burst_at_bus_reset || eager || chance(
                40
            )) && rd_beats_owed[c] + int'(next_rd[c].beats_m1) + 1 <= cap_beats(
                c
            )) begin
          rq_valid[c] <= 1'b1;
          rq[c] <= next_rd[c];
          next_rd_ok[c] = 1'b0;
        end else begin
          rq_valid[c] <= 1'b0;
        end
      end
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      automatic bit held = wq_valid[w] && rst_n && !wq_ready[w];
      automatic bit data_held = wd_valid[w] && rst_n && !wd_ready[w];
      if (!rst_n && !release_cycle_next()) begin
        wq_valid[w] <= 1'b0;
        wd_valid[w] <= 1'b0;
        next_wr_ok[w] = 1'b0;
      end else begin
        if (!held) begin
          if (!next_wr_ok[w] && traffic && reqs_left[RD_CLIENTS+w] > 0) begin
            next_wr[w] = make_req(CL_STATE_WR + w);
            next_wr_ok[w] = 1'b1;
            reqs_left[RD_CLIENTS+w]--;
          end
          if (next_wr_ok[w] && (burst_at_release || burst_at_bus_reset || eager || chance(40))) begin
            wq_valid[w] <= 1'b1;
            wq[w] <= next_wr[w];
            next_wr_ok[w] = 1'b0;
          end else begin
            wq_valid[w] <= 1'b0;
          end
        end
        if (!data_held) begin
          if (drive_w[w].size() != 0 && (eager || chance(80))) begin
            wd_valid[w] <= 1'b1;
            wd_data[w]  <= drive_w[w][0].data;
            wd_strb[w]  <= drive_w[w][0].strb;
            wd_last[w]  <= drive_w_last[w][0];
          end else begin
            wd_valid[w] <= 1'b0;
          end
        end
      end
    end
    if (release_cycle == cycle + 1) burst_at_release = 1'b0;
    if (bus_hold > 0 || bus_release_pending) burst_at_bus_reset = 1'b0;

    // scheduler takes and bucket settings
    take_valid <= 1'b0;
    if (takes_on && rst_n && chance(10)) begin
      automatic int t = chance(80) ? urange(0, REGIONS - 1) : urange(0, TENANTS - 1);
      if (level[t] >= 0) begin
        take_valid  <= 1'b1;
        take_tenant <= TENANT_W'(t);
        take_bytes  <= chance(70) ? STEP_BYTES_W'(urange(1, 1 << 16)) : $urandom();
      end
    end
    if (cycle % 700 == 0) begin
      automatic bucket_cfg_t [TENANTS-1:0] next_bucket = bucket;
      automatic int t = urange(0, TENANTS - 1);
      next_bucket[t].limit_en = chance(70);
      next_bucket[t].rate = chance(50) ? BUCKET_RATE_W'(urange(0, 4096)) :
          BUCKET_RATE_W'($urandom());
      case (urange(
          0, 3
      ))
        0: next_bucket[t].depth = '0;
        1: next_bucket[t].depth = BUCKET_DEPTH_W'(urange(1, 1 << 12));
        2: next_bucket[t].depth = BUCKET_DEPTH_W'(urange(1, 1 << 22));
        default: next_bucket[t].depth = $urandom();
      endcase
      bucket <= next_bucket;
    end
  end

  // the release edge is the one driven by this cycle
  function automatic bit release_cycle_next();
    return release_cycle == cycle + 1;
  endfunction

  // ---------------------------------------------------------------------------------
  // Phases

  function automatic bit all_issued();
    foreach (reqs_left[i]) if (reqs_left[i] > 0) return 1'b0;
    foreach (next_rd_ok[c]) if (next_rd_ok[c]) return 1'b0;
    foreach (next_wr_ok[w]) if (next_wr_ok[w]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_drained(input string phase, input int limit);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > limit) $fatal(1, "tb_dma: %s phase did not drain in %0d cycles", phase, limit);
    end while (!(all_issued() && clients_idle() && memory_idle() && !release_pending &&
                 reset_hold == 0 && rst_n && bus_hold == 0 && !bus_release_pending && axi_rst_n));
    repeat (8) @(negedge clk);
  endtask

  task automatic check_phase(input string phase);
    for (int t = 0; t < TENANTS; t++) begin
      if (got_deny[t] > exp_deny[t] || got_deny[t] < exp_deny[t] - deny_slack[t]) begin
        fail($sformatf(
             "%s: tenant %0d had %0d denials counted, expected %0d",
             phase,
             t,
             got_deny[t],
             exp_deny[t]
             ));
      end
      exp_deny[t] = 0;
      got_deny[t] = 0;
      deny_slack[t] = 0;
    end
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (exp_rd[c].size() != 0 || exp_ar[c].size() != 0 || sent_r[c].size() != 0) begin
        fail($sformatf("%s: read client %0d left work behind", phase, c));
      end
    end
    for (int w = 0; w < WR_CLIENTS; w++) begin
      if (exp_wr[w].size() != 0 || exp_aw[w].size() != 0 || exp_w[w].size() != 0 ||
          sent_b[w].size() != 0) begin
        fail($sformatf("%s: write client %0d left work behind", phase, w));
      end
    end
    if (exp_cnt_rd.size() != 0 || got_cnt_rd.size() != 0 || exp_cnt_wr.size() != 0 ||
        got_cnt_wr.size() != 0) begin
      fail($sformatf("%s: counter events left over", phase));
    end
    if (w_expect.size() != 0) fail($sformatf("%s: write beats never sent", phase));
    $display("tb_dma: %s phase done at cycle %0d: %0d requests, %0d denied bursts, %0d bus errors",
             phase, cycle, requests_done, denied_bursts, bus_errors);
  endtask

  task automatic start_traffic(input int reads, input int writes);
    for (int c = 0; c < RD_CLIENTS; c++) reqs_left[c] = reads;
    reqs_left[RD_CLIENTS] = writes;
    reqs_left[RD_CLIENTS+1] = writes;
    traffic = 1'b1;
  endtask

  // Latency runs from the AR handshake to the first R beat. The memory model drives a
  // beat in the cycle after its due cycle, so due is set one cycle early.
  task automatic full_port(input int latency_lo, input int latency_hi);
    int requests = (FULL_PORT_WARM_UP + FULL_PORT_SPAN) / AXI_MAX_BEATS;
    new_windows(1'b1);
    lat_min = latency_lo - 1;
    lat_max = latency_hi - 1;
    backpressure = 0;
    eager = 1'b1;
    aligned = 1'b1;
    len_mode = 2;
    start_traffic(0, 0);
    reqs_left[CL_WEIGHT] = requests;
    reqs_left[CL_BIAS] = requests;
    reqs_left[CL_OPERAND] = requests;
    reqs_left[CL_STATE_RD] = requests;
    window_r = 0;
    window_start = cycle + FULL_PORT_WARM_UP;
    window_end = window_start + FULL_PORT_SPAN;
    while (cycle < window_end) @(negedge clk);
    start_traffic(0, 0);
    wait_drained("full port", 200000);
    check_phase("full port");
    $display("tb_dma: %0d read beats in %0d cycles (%0d.%02d%%) at %0d to %0d cycles of latency",
             window_r, FULL_PORT_SPAN, window_r * 100 / FULL_PORT_SPAN,
             window_r * 10000 / FULL_PORT_SPAN % 100, latency_lo, latency_hi);
    if (window_r * 100 < FULL_PORT_SPAN * 99) begin
      fail($sformatf("read port below 99%% at %0d to %0d cycles of latency", latency_lo,
                     latency_hi));
    end
    eager = 1'b0;
    aligned = 1'b0;
    lat_min = 1;
    lat_max = 300;
    backpressure = 30;
    len_mode = 0;
  endtask

  initial begin
    int hold;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dma: seed %0d", seed);
    foreach (reqs_left[i]) reqs_left[i] = 0;
    foreach (next_rd_ok[c]) next_rd_ok[c] = 1'b0;
    foreach (next_wr_ok[w]) next_wr_ok[w] = 1'b0;
    foreach (rq_valid[c]) rq_valid[c] = 1'b0;
    foreach (wq_valid[w]) wq_valid[w] = 1'b0;
    foreach (wd_valid[w]) wd_valid[w] = 1'b0;
    new_windows(1'b0);
    for (int t = 0; t < TENANTS; t++) begin
      bucket[t].limit_en = chance(70);
      bucket[t].rate = BUCKET_RATE_W'(urange(0, 4096));
      bucket[t].depth = BUCKET_DEPTH_W'(urange(0, 1 << 20));
    end

    // power-up with both resets, and requests from the first cycle after release
    reset_axi_too = 1'b1;
    burst_at_release = 1'b1;
    reset_hold = 12;
    start_traffic(6, 6);
    wait_drained("power-up", 100000);
    if (quiet_seen != 0) fail("quiet period after power-up with both resets");
    check_phase("power-up");

    // random traffic
    new_windows(1'b0);
    start_traffic(300, 250);
    wait_drained("random", 1000000);
    check_phase("random");

    // long latency without backpressure, to fill every outstanding limit
    new_windows(1'b1);
    lat_min = 250;
    lat_max = 300;
    backpressure = 0;
    len_mode = 1;
    start_traffic(30, 40);
    wait_drained("saturation", 400000);
    check_phase("saturation");
    if (max_reads != AXI_MAX_READS) fail($sformatf("reads outstanding peaked at %0d", max_reads));

    // The weight stream alone fills every read, where with the others offering it
    // leaves them theirs
    max_weight = 0;
    start_traffic(0, 0);
    reqs_left[CL_WEIGHT] = 60;
    wait_drained("weight saturation", 400000);
    check_phase("weight saturation");
    if (max_weight != AXI_MAX_READS) fail($sformatf("weight reads peaked at %0d", max_weight));
    if (max_writes != AXI_MAX_WRITES)
      fail($sformatf("writes outstanding peaked at %0d", max_writes));
    lat_min = 1;
    lat_max = 300;
    backpressure = 30;
    len_mode = 0;

    // Throughput: with single-beat reads on every client at a few cycles of latency the
    // weight stream stays below its share of reads in flight, so it goes first and alone
    // must fill the read address channel. Then one client each fills the read and write
    // data channels with full bursts. Requests stay inside open windows here, because
    // a denied read burst waits for the client's earlier bursts to return.
    new_windows(1'b1);
    lat_min = 1;
    lat_max = 4;
    backpressure = 0;
    eager = 1'b1;
    len_mode = 3;
    start_traffic(600, 0);
    reqs_left[CL_WEIGHT] = 3000;
    window_start = cycle + 200;
    window_end = window_start + 2000;
    wait_drained("address rate", 200000);
    check_phase("address rate");
    $display("tb_dma: %0d read addresses in 2000 cycles, %0d of them weight", window_ar,
             window_weight);
    if (window_ar < 1900) fail("read address channel below one burst per cycle");
    if (window_weight < 1900)
      fail("weight stream below its share did not go first on the read addresses");
    window_r = 0;
    window_w = 0;
    len_mode = 2;
    start_traffic(0, 0);
    reqs_left[CL_OPERAND] = 400;
    reqs_left[RD_CLIENTS] = 400;
    window_start = cycle + 200;
    window_end = window_start + 2000;
    window_ar = 0;
    wait_drained("beat rate", 200000);
    check_phase("beat rate");
    $display("tb_dma: %0d read beats and %0d write beats in 2000 cycles", window_r, window_w);
    if (window_r < 1900 || window_w < 1900) fail("read or write port below one beat per cycle");
    eager = 1'b0;
    lat_max = 300;
    backpressure = 30;
    len_mode = 0;

    // Block reset alone, memory kept running. The first one is short and lands while
    // a write burst is half sent and an address waits; the second one is long.
    for (int round = 0; round < 2; round++) begin
      new_windows(1'b0);
      start_traffic(150, 150);
      repeat (3000) @(negedge clk);
      // The short reset waits for a read address held back by the memory, a write
      // address waiting too, and a write burst with beats still to send.
      if (round == 0) ar_stall = MAX_CYCLES;
      forever begin
        @(negedge clk);
        if (reqs_left[RD_CLIENTS] < 20) start_traffic(150, 150);
        if (m_axi_wvalid && w_pending.size() != 0 && w_pending[0].len >= 9 &&
            w_pending[0].beat <= 2 &&
            (round == 1 || (m_axi_arvalid && m_axi_awvalid && !m_axi_awready))) begin
          break;
        end
      end
      if (round == 0) begin
        ar_stall = 30;
        aw_stall = 30;
      end
      reset_axi_too = 1'b0;
      burst_at_release = 1'b1;
      reset_hold = (round == 0) ? urange(1, 3) : urange(20, 60);
      $display(
          "tb_dma: block reset for %0d cycles at cycle %0d (addresses waiting: read %0d, write %0d)",
          reset_hold, cycle, m_axi_arvalid, m_axi_awvalid);
      start_traffic(80, 80);
      wait_drained("block reset", 1000000);
      check_phase("block reset");
    end
    if (zero_beats == 0) fail("no owed write beat was sent after a block reset");
    if (orphan_aw == 0 || orphan_ar == 0) begin
      fail($sformatf(
           "addresses held across a block reset: %0d read, %0d write", orphan_ar, orphan_aw));
    end
    if (leftover_r + leftover_b == 0) fail("no leftover response was dropped in the quiet period");
    if (quiet_seen < QUIET_CYCLES) fail("quiet period not observed after a block reset alone");

    // Memory-side reset alone with reads and writes outstanding and a write burst half
    // sent. The long one lets every client answer what it held and post new requests
    // before release. The short one ends while the answers are still going out.
    for (int round = 0; round < 2; round++) begin
      new_windows(1'b0);
      start_traffic(150, 150);
      repeat (3000) @(negedge clk);
      forever begin
        @(negedge clk);
        if (reqs_left[RD_CLIENTS] < 20) start_traffic(150, 150);
        if (reads_out >= 4 && writes_out >= 2 && m_axi_wvalid && w_pending.size() != 0 &&
            w_pending[0].beat >= 1 && w_pending[0].beat < w_pending[0].len) begin
          break;
        end
      end
      bus_hold = (round == 0) ? 2500 : urange(1, 5);
      burst_at_bus_reset = 1'b1;
      $display("tb_dma: memory-side reset for %0d cycles at cycle %0d with %0d reads and %0d writes outstanding",
               bus_hold, cycle, reads_out, writes_out);
      start_traffic(80, 80);
      wait_drained("memory reset", 1000000);
      check_phase("memory reset");
    end
    if (first_cycle_due == 0) fail("no read burst waited through a memory-side reset");

    // Memory-side reset from idle, with a request of every client offered in the cycle
    // before its first edge. The queues are empty, so every client's request is taken at
    // that edge and is answered as a bus error. Later requests wait for release.
    begin
      int taken_before;
      taken_before = taken_at_reset;
      new_windows(1'b0);
      bus_hold = 50;
      burst_at_bus_reset = 1'b1;
      $display("tb_dma: memory-side reset for %0d cycles at cycle %0d from idle", bus_hold,
               cycle);
      start_traffic(20, 20);
      wait_drained("memory reset", 1000000);
      check_phase("memory reset");
      if (taken_at_reset - taken_before != PORTS) begin
        fail($sformatf("%0d of %0d idle clients had a request taken at the first edge",
                       taken_at_reset - taken_before, PORTS));
      end
    end
    if (flush_beats == 0 || flush_writes == 0) begin
      fail($sformatf("memory-side reset answered %0d read beats and %0d writes", flush_beats,
                     flush_writes));
    end

    // Tenant reset under long latency, so that the tenant has bursts on the bus and
    // more queued behind other tenants' bursts. Its queued bursts and the requests it
    // makes while cut off are answered here, the others run on unchanged. The cut
    // ends only once the tenant has nothing open, as in containment.
    for (int round = 0; round < 2; round++) begin
      int waited = 0;
      new_windows(round == 0);
      lat_min = 200;
      lat_max = 300;
      backpressure = 10;
      cut_tenant = urange(0, REGIONS - 1);
      start_traffic(200, 200);
      repeat (1500) @(negedge clk);
      while (!(queued_of(cut_tenant) >= 3 && reads_out >= 8 && writes_out >= 2 &&
               on_bus_rd(cut_tenant) >= 1 && on_bus_wr(cut_tenant) >= 1)) begin
        @(negedge clk);
        if (reqs_left[RD_CLIENTS] < 20) start_traffic(200, 200);
        if (++waited > 200000) begin
          $fatal(1, "tb_dma: tenant %0d never queued behind others with a read and a write on the bus",
                 cut_tenant);
        end
      end
      $display("tb_dma: tenant %0d cut at cycle %0d with %0d bursts queued behind others, %0d+%0d of its own on the bus, %0d reads and %0d writes outstanding",
               cut_tenant, cycle, queued_of(cut_tenant), on_bus_rd(cut_tenant),
               on_bus_wr(cut_tenant), reads_out, writes_out);
      cut_start = 1'b1;
      repeat (3000) @(negedge clk);
      avoid_tenant = cut_tenant;
      waited = 0;
      while (tenant_pending(cut_tenant)) begin
        @(negedge clk);
        if (++waited > 200000) $fatal(1, "tb_dma: tenant %0d still busy after its cut", cut_tenant);
      end
      cut_stop = 1'b1;
      repeat (4) @(negedge clk);
      avoid_tenant = -1;
      start_traffic(60, 60);
      wait_drained("tenant reset", 1000000);
      check_phase("tenant reset");
      cut_addr.delete();
    end
    lat_min = 1;
    lat_max = 300;
    backpressure = 30;
    if (cut_on_bus_rd == 0 || cut_on_bus_wr == 0 || cut_queued_rd == 0 || cut_queued_wr == 0 ||
        cut_behind == 0 || cut_beats == 0 || cut_writes == 0 || cut_late_bursts == 0 ||
        cut_others == 0) begin
      fail($sformatf(
           "tenant reset: %0d+%0d on the bus, %0d+%0d queued (%0d behind others), %0d beats and %0d writes answered, %0d late, %0d others issued",
           cut_on_bus_rd, cut_on_bus_wr, cut_queued_rd, cut_queued_wr, cut_behind, cut_beats,
           cut_writes, cut_late_bursts, cut_others));
    end

    // Full read port at long latency, four read clients backlogged with 16-beat reads
    // and no backpressure.
    // 32 bursts of 16 beats are 512 beats, twice a 256-cycle round trip, so R must carry
    // a beat in at least 99% of the cycles. This runs last to keep the random sequence
    // of the phases above.
    full_port(256, 256);
    full_port(250, 260);

    if (edge_hits == 0 || denied_bursts == 0 || bus_errors == 0) begin
      fail($sformatf(
           "coverage: %0d edge requests, %0d denied, %0d bus errors",
           edge_hits,
           denied_bursts,
           bus_errors
           ));
    end
    if (errors != 0) $fatal(1, "tb_dma: %0d errors", errors);
    $display(
        "tb_dma: peaks %0d reads, %0d weight reads, %0d writes; %0d zero-strobe beats, %0d+%0d leftovers dropped, %0d+%0d addresses held over a reset",
        max_reads, max_weight, max_writes, zero_beats, leftover_r, leftover_b, orphan_ar,
        orphan_aw);
    $display("tb_dma: memory-side reset answered %0d read beats and %0d write requests (%0d taken at its first edge), reads within %0d cycles; first cycle after release: %0d read (%0d due), %0d write addresses",
             flush_beats, flush_writes, taken_at_reset, flush_time, first_cycle_ar, first_cycle_due,
             first_cycle_aw);
    $display("tb_dma: tenant reset cut %0d reads and %0d writes on the bus, answered %0d+%0d queued (%0d behind others) and %0d late bursts with %0d error beats and %0d write responses; %0d bursts of others issued meanwhile",
             cut_on_bus_rd, cut_on_bus_wr, cut_queued_rd, cut_queued_wr, cut_behind, cut_late_bursts,
             cut_beats, cut_writes, cut_others);
    $display("PASS dma (seed %0d, %0d cycles, %0d requests)", seed, cycle, requests_done);
    $finish;
  end

endmodule
