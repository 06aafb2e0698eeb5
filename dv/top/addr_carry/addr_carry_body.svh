// Jobs of two tenants whose regions each cross a boundary, one tenant on 16 MB boundaries and
// the other on 4 KB pages. Included inside a test scope that sets TEST_NAME.

localparam int CLIENTS = 7;
localparam addr_t SPAN_16M = addr_t'(1) << 24;
localparam addr_t PAGE = addr_t'(1) << 12;
localparam addr_t PAGE_GROUP = addr_t'(1) << 16;
localparam string CLIENT_NAMES[CLIENTS] = '{
    "descriptor fetch",
    "weight stream",
    "bias stream",
    "operand load",
    "state read",
    "state write",
    "completion records"
};

// Burst ends and starts on boundaries, by client
bit ends_at[CLIENTS][addr_t];
bit starts_at[CLIENTS][addr_t];

function automatic bit on_boundary(addr_t addr);
  return addr % SPAN_16M == 0 || (addr % PAGE == 0 && addr % PAGE_GROUP != 0);
endfunction

function automatic void note_burst(int id, addr_t addr, int len);
  addr_t stop = addr + addr_t'(64 * (len + 1));
  if (id >= CLIENTS) return;
  if (on_boundary(addr)) starts_at[id][addr] = 1;
  if (on_boundary(stop)) ends_at[id][stop] = 1;
endfunction

task automatic watch_bursts();
  forever begin
    @(posedge clk);
    if (axi_rst_n && m_axi_arvalid && m_axi_arready) note_burst(int'(m_axi_arid), addr_t'(m_axi_araddr), int'(m_axi_arlen));
    if (axi_rst_n && m_axi_awvalid && m_axi_awready) note_burst(int'(m_axi_awid), addr_t'(m_axi_awaddr), int'(m_axi_awlen));
  end
endtask

// Every client must have read or written both sides of a 16 MB boundary and of a page, in
// bursts of its own that meet there. Otherwise the case has lost its crossings and the test
// would pass without using a carry.
function automatic void check_crossings();
  for (int id = 0; id < CLIENTS; id++) begin
    bit starts[addr_t] = starts_at[id];
    int wide = 0;
    int pages = 0;
    foreach (starts[addr]) begin
      if (!ends_at[id].exists(addr)) continue;
      if (addr % SPAN_16M == 0) wide++;
      else pages++;
    end
    $display("%s: %s met at %0d 16 MB boundaries and %0d pages", TEST_NAME, CLIENT_NAMES[id], wide, pages);
    check(wide > 0, $sformatf("%s never crossed a 16 MB boundary", CLIENT_NAMES[id]));
    check(pages > 0, $sformatf("%s never crossed a 4 KB page", CLIENT_NAMES[id]));
  end
endfunction

task automatic run_addr_carry();
  watchdog_limit = 20_000_000;
  settings_from_plusargs();
  load_case("addr_carry");
  mem.latency_min = 1;
  mem.latency_max = 300;
  mem.backpressure_pct = 20;
  reset_block();
  check_identity();
  fork
    watch_bursts();
  join_none
  run_case(5_000_000);
  check_crossings();
  finish(TEST_NAME);
endtask
