// Top-level bench, included once in tb_top

import bnp_tb_pkg::*;
import bnp_ref_pkg::*;

`ifdef BNP_PNR
localparam int LANES = 4;
localparam int STREAMS = 8;
`else
localparam int LANES = 16;
localparam int STREAMS = 64;
`endif

logic clk = 0;
logic rst_n = 0;
logic axi_rst_n = 0;
longint cycle = 0;
longint watchdog_limit = 5_000_000;
int errors = 0;

always #1 clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > watchdog_limit) $fatal(1, "watchdog expired at cycle %0d", cycle);
end

function automatic void check(bit condition, string what);
  if (!condition) begin
    errors++;
    $error("%s", what);
  end
endfunction

// Ports of the block
logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready, s_axil_bvalid, s_axil_bready;
logic s_axil_arvalid, s_axil_arready, s_axil_rvalid, s_axil_rready;
logic [16:0] s_axil_awaddr, s_axil_araddr;
logic [2:0] s_axil_awprot, s_axil_arprot;
logic [31:0] s_axil_wdata, s_axil_rdata;
logic [3:0] s_axil_wstrb;
logic [1:0] s_axil_bresp, s_axil_rresp;

logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast, m_axi_bvalid, m_axi_bready;
logic m_axi_arvalid, m_axi_arready, m_axi_rvalid, m_axi_rready, m_axi_rlast;
logic [3:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid, m_axi_awcache, m_axi_arcache;
logic [39:0] m_axi_awaddr, m_axi_araddr;
logic [7:0] m_axi_awlen, m_axi_arlen;
logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
logic [511:0] m_axi_wdata, m_axi_rdata;
logic [63:0] m_axi_wstrb;
logic [15:0] irq;

bnp_top dut (
    .clk(clk),
    .rst_n(rst_n),
    .axi_rst_n(axi_rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .irq(irq)
);

bnp_axil_master lite (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr(s_axil_awaddr),
    .awprot(s_axil_awprot),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr(s_axil_araddr),
    .arprot(s_axil_arprot),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp)
);

bnp_axi_mem mem (
    .clk(clk),
    .rst_n(axi_rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast)
);

bnp_irq_mon irq_mon (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq)
);

// Port rules around the block reset
logic [3:0] reset_age = '0;
logic [3:0] run_age = '0;
logic previous_arvalid = 0;
logic previous_awvalid = 0;
longint reset_bursts_started = 0;

always @(posedge clk) begin
  reset_age <= rst_n ? '0 : (reset_age == 4'hF ? reset_age : reset_age + 1);
  run_age <= !rst_n ? '0 : (run_age == 4'hF ? run_age : run_age + 1);
  previous_arvalid <= m_axi_arvalid;
  previous_awvalid <= m_axi_awvalid;
  if (!rst_n && reset_age >= 2) begin
    check(!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid,
          $sformatf("AXI4-Lite slave active in reset at cycle %0d", cycle));
    check(!m_axi_rready && !m_axi_bready, $sformatf("RREADY or BREADY high in reset at cycle %0d", cycle));
    if ((m_axi_arvalid && !previous_arvalid) || (m_axi_awvalid && !previous_awvalid)) reset_bursts_started++;
  end
  if (rst_n && run_age >= 2 && axi_rst_n) begin
    check(m_axi_rready === 1'b1 && m_axi_bready === 1'b1, $sformatf("RREADY or BREADY low at cycle %0d", cycle));
  end
end

// Completion records go out as one beat whose strobes cover exactly one 16-byte record. A zero
// strobe is let through because the bus stage may finish a cut burst that way after a block reset.
localparam int COMPLETION_ID = 6;
logic [3:0] write_ids[$];
logic [7:0] write_lens[$];
longint completion_writes = 0;

always @(posedge clk) begin
  if (!axi_rst_n) begin
    write_ids.delete();
    write_lens.delete();
  end
  if (m_axi_awvalid && m_axi_awready) begin
    write_ids.push_back(m_axi_awid);
    write_lens.push_back(m_axi_awlen);
  end
  if (m_axi_wvalid && m_axi_wready && write_ids.size() != 0) begin
    if (write_ids[0] == COMPLETION_ID) begin
      completion_writes++;
      check(write_lens[0] == 0, $sformatf("completion write of %0d beats", write_lens[0] + 1));
      check(m_axi_wstrb == 0 || m_axi_wstrb == 64'hFFFF || m_axi_wstrb == 64'hFFFF << 16 ||
            m_axi_wstrb == 64'hFFFF << 32 || m_axi_wstrb == 64'hFFFF << 48,
            $sformatf("completion write strobes %h", m_axi_wstrb));
    end
    if (m_axi_wlast) begin
      void'(write_ids.pop_front());
      void'(write_lens.pop_front());
    end
  end
end

// Firewall and ID rules on every burst of the master. A burst must lie wholly inside a
// window that enables its direction. The bus carries no tenant, so we accept any tenant's
// window, and we keep every setting a window has had since both resets were last asserted,
// because a burst that entered the firewall before a window was narrowed may still go out
// after it. Window registers are followed from the AXI4-Lite port and taken as set once
// both the address and the data of the write are accepted.
typedef struct {
  addr_t first;
  addr_t last;
  bit read;
  bit write;
} window_t;

localparam int WINDOW_SLOTS = 64;
localparam int MAX_READ_ID = 4;
localparam int STATE_WRITE_ID = 5;

int window_reg_slot[int unsigned];
logic [31:0] window_regs[WINDOW_SLOTS][4];
window_t windows_seen[$];
longint firewall_breaches = 0;
longint id_breaches = 0;
longint bursts_checked = 0;
logic window_aw_taken = 0;
logic window_w_taken = 0;
logic [16:0] window_write_addr;
logic [31:0] window_write_data;
logic [3:0] window_write_strobe;

initial begin
  for (int tenant = 0; tenant < 16; tenant++) begin
    for (int window = 0; window < 4; window++) begin
      window_reg_slot[regs("WIN_BASE_LO", tenant, window)] = 16 * tenant + 4 * window + 0;
      window_reg_slot[regs("WIN_BASE_HI", tenant, window)] = 16 * tenant + 4 * window + 1;
      window_reg_slot[regs("WIN_LIMIT_LO", tenant, window)] = 16 * tenant + 4 * window + 2;
      window_reg_slot[regs("WIN_LIMIT_HI", tenant, window)] = 16 * tenant + 4 * window + 3;
    end
  end
end

function automatic window_t window_setting(int slot);
  window_t setting;
  setting.first = {24'h0, window_regs[slot][1][7:0], window_regs[slot][0][31:6], 6'h00};
  setting.last = {24'h0, window_regs[slot][3][7:0], window_regs[slot][2][31:6], 6'h3F};
  setting.read = window_regs[slot][3][16];
  setting.write = window_regs[slot][3][17];
  return setting;
endfunction

function automatic void window_write(logic [16:0] addr, logic [31:0] data, logic [3:0] strobe);
  int code;
  int slot;
  window_t setting;
  if (!window_reg_slot.exists(int'(addr))) return;
  code = window_reg_slot[int'(addr)];
  slot = code / 4;
  for (int lane = 0; lane < 4; lane++) begin
    if (strobe[lane]) window_regs[slot][code%4][8*lane+:8] = data[8*lane+:8];
  end
  setting = window_setting(slot);
  if (!(setting.read || setting.write) || setting.first > setting.last) return;
  foreach (windows_seen[index]) if (windows_seen[index] == setting) return;
  windows_seen.push_back(setting);
endfunction

function automatic bit burst_allowed(addr_t first, int len, bit write);
  addr_t last = first + addr_t'(64 * (len + 1)) - 1;
  foreach (windows_seen[index]) begin
    if ((write ? windows_seen[index].write : windows_seen[index].read) && first >= windows_seen[index].first &&
        last <= windows_seen[index].last) begin
      return 1;
    end
  end
  return 0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (window_regs[slot]) begin
      window_regs[slot][0] = '0;
      window_regs[slot][1] = '0;
      window_regs[slot][2] = 32'h3F;
      window_regs[slot][3] = '0;
    end
    if (!axi_rst_n) windows_seen.delete();
    window_aw_taken = 0;
    window_w_taken = 0;
  end else begin
    if (s_axil_awvalid && s_axil_awready) begin
      window_aw_taken = 1;
      window_write_addr = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      window_w_taken = 1;
      window_write_data = s_axil_wdata;
      window_write_strobe = s_axil_wstrb;
    end
    if (window_aw_taken && window_w_taken) begin
      window_write(window_write_addr, window_write_data, window_write_strobe);
      window_aw_taken = 0;
      window_w_taken = 0;
    end
  end

  if (axi_rst_n && m_axi_arvalid && m_axi_arready) begin
    bursts_checked++;
    if (int'(m_axi_arid) > MAX_READ_ID) begin
      id_breaches++;
      check(0, $sformatf("read burst at %h with ID %0d, which no read client uses, at cycle %0d", m_axi_araddr,
                         m_axi_arid, cycle));
    end
    if (!burst_allowed(addr_t'(m_axi_araddr), int'(m_axi_arlen), 0)) begin
      firewall_breaches++;
      check(0, $sformatf("read burst of ID %0d at %h, %0d beats, outside every read window at cycle %0d",
                         m_axi_arid, m_axi_araddr, m_axi_arlen + 1, cycle));
    end
  end
  if (axi_rst_n && m_axi_awvalid && m_axi_awready) begin
    bursts_checked++;
    if (m_axi_awid != STATE_WRITE_ID && m_axi_awid != COMPLETION_ID) begin
      id_breaches++;
      check(0, $sformatf("write burst at %h with ID %0d, which no write client uses, at cycle %0d", m_axi_awaddr,
                         m_axi_awid, cycle));
    end
    if (!burst_allowed(addr_t'(m_axi_awaddr), int'(m_axi_awlen), 1)) begin
      firewall_breaches++;
      check(0, $sformatf("write burst of ID %0d at %h, %0d beats, outside every write window at cycle %0d",
                         m_axi_awid, m_axi_awaddr, m_axi_awlen + 1, cycle));
    end
  end
end

// A tenant whose INT_ENABLE is zero must hold its irq low. The enables are followed from the
// AXI4-Lite port. A write can take effect before its response, so a tenant is not checked from
// the address of an INT_ENABLE write until its response, and then from the second cycle after
// it. A tenant reset clears the enables only when it ends, so a tenant is not checked from its
// RESET write until its next INT_ENABLE write answered OKAY.
localparam int IRQ_SETTLE = 2;

int unsigned int_enable_addr[16];
int unsigned reset_addr;
int unsigned status_addr;
logic [1:0] int_enable_now[16];
logic [15:0] int_enable_writing;
logic [15:0] tenant_reset_seen;
longint int_enable_since[16];
longint masked_irq_cycles = 0;
logic [16:0] snoop_addr;
logic [31:0] snoop_data;
logic [3:0] snoop_strobe;

initial begin
  for (int tenant = 0; tenant < 16; tenant++) int_enable_addr[tenant] = tenant_reg(tenant, "INT_ENABLE");
  reset_addr = regs("RESET");
  status_addr = regs("STATUS");
end

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (int_enable_now[tenant]) begin
      int_enable_now[tenant] = '0;
      int_enable_since[tenant] = cycle;
    end
    int_enable_writing = '0;
    tenant_reset_seen = '0;
  end else begin
    if (s_axil_awvalid && s_axil_awready) begin
      snoop_addr = s_axil_awaddr;
      for (int tenant = 0; tenant < 16; tenant++) begin
        if (s_axil_awaddr == 17'(int_enable_addr[tenant])) int_enable_writing[tenant] = 1;
      end
    end
    if (s_axil_wvalid && s_axil_wready) begin
      snoop_data = s_axil_wdata;
      snoop_strobe = s_axil_wstrb;
    end
    if (s_axil_bvalid && s_axil_bready) begin
      for (int tenant = 0; tenant < 16; tenant++) begin
        if (snoop_addr == 17'(int_enable_addr[tenant])) begin
          if (s_axil_bresp == 2'b00) begin
            if (snoop_strobe[0]) int_enable_now[tenant] = snoop_data[1:0];
            tenant_reset_seen[tenant] = 0;
          end
          int_enable_writing[tenant] = 0;
          int_enable_since[tenant] = cycle;
        end
        if (snoop_addr == 17'(reset_addr) && s_axil_bresp == 2'b00 && snoop_strobe[tenant/8] &&
            snoop_data[tenant]) begin
          tenant_reset_seen[tenant] = 1;
        end
      end
    end
    for (int tenant = 0; tenant < 16; tenant++) begin
      if (!int_enable_writing[tenant] && !tenant_reset_seen[tenant] && int_enable_now[tenant] == 0 &&
          cycle > int_enable_since[tenant] + IRQ_SETTLE) begin
        masked_irq_cycles++;
        check(irq[tenant] !== 1'b1, $sformatf("irq of tenant %0d high with INT_ENABLE zero at cycle %0d", tenant,
                                              cycle));
      end
    end
  end
end

// STATUS.IDLE promises that nothing is outstanding on the master, so a read of STATUS that
// returns IDLE must have seen the master quiet in some cycle between its address and its data.
logic status_read_open = 0;
logic master_quiet_seen = 0;
longint idle_reads_checked = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    status_read_open = 0;
  end else begin
    if (s_axil_arvalid && s_axil_arready) begin
      status_read_open = s_axil_araddr == 17'(status_addr);
      master_quiet_seen = 0;
    end
    if (mem.reads_outstanding == 0 && mem.writes_outstanding == 0 && !m_axi_arvalid && !m_axi_awvalid &&
        !m_axi_wvalid) begin
      master_quiet_seen = 1;
    end
    if (s_axil_rvalid && s_axil_rready && status_read_open) begin
      if (s_axil_rresp == 2'b00 && (s_axil_rdata & regs("STATUS_IDLE")) != 0) begin
        idle_reads_checked++;
        check(master_quiet_seen, $sformatf("STATUS reads IDLE at cycle %0d with the master busy throughout the read",
                                           cycle));
      end
      status_read_open = 0;
    end
  end
end

// Expected ERR_STATUS of every tenant. A block reset clears it, and so do an accepted tenant
// reset and an accepted W1C write for their bits. A record with a status other than 0 adds
// JOB_ERROR, and a test adds the bits of any other fault it causes with expect_err_status.
logic [31:0] want_err_status[16];
logic [16:0] lite_write_addr;
logic [31:0] lite_write_bits;

function automatic void expect_err_status(int tenant, logic [31:0] bits);
  want_err_status[tenant] |= bits;
endfunction

function automatic void lite_write_done(logic [16:0] addr, logic [31:0] bits);
  for (int tenant = 0; tenant < 16; tenant++) begin
    if (addr == 17'(tenant_reg(tenant, "ERR_STATUS"))) want_err_status[tenant] &= ~bits;
    if (addr == 17'(regs("RESET")) && bits[tenant]) want_err_status[tenant] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (want_err_status[tenant]) want_err_status[tenant] = 0;
  end else begin
    if (s_axil_awvalid && s_axil_awready) lite_write_addr = s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      for (int lane = 0; lane < 4; lane++) begin
        lite_write_bits[8*lane+:8] = s_axil_wstrb[lane] ? s_axil_wdata[8*lane+:8] : 8'h00;
      end
    end
    if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00) lite_write_done(lite_write_addr, lite_write_bits);
  end
end

// Every tenant's ERR_STATUS against the bits the test expects
task automatic check_err_status(string what);
  string faulted = "";
  for (int tenant = 0; tenant < 16; tenant++) begin
    logic [31:0] value;
    lite.reg_read(tenant_reg(tenant, "ERR_STATUS"), value);
    check(value == want_err_status[tenant], $sformatf("%s: ERR_STATUS of tenant %0d reads %h, expected %h", what,
                                                      tenant, value, want_err_status[tenant]));
    if (want_err_status[tenant] != 0) faulted = {faulted, $sformatf(" %0d:%h", tenant, want_err_status[tenant])};
  end
  $display("%s: ERR_STATUS of 16 tenants checked, expected zero except%s", what, faulted == "" ? " none" : faulted);
endtask

// Case files, the reference image and the completion records
bnp_job_list list;
bnp_mem_image expected_image;
bnp_ref_model model;
range_t skip_ranges[$];
cpl_t got_records[int unsigned];
cpl_t want_records[int unsigned];
int tail[16];
int consumed[16];
longint want_charge[16];
longint want_jobs[16];

task automatic reset_block(int cycles = 8);
  @(negedge clk);
  rst_n = 0;
  axi_rst_n = 0;
  repeat (cycles) @(negedge clk);
  rst_n = 1;
  axi_rst_n = 1;
  foreach (tail[tenant]) begin
    tail[tenant] = 0;
    consumed[tenant] = 0;
    want_charge[tenant] = 0;
    want_jobs[tenant] = 0;
  end
endtask

// Stimulus streams. The bus models and the body draw from generators of their own, seeded
// from the test's name, a seed and the stream's name, so a test runs the same whichever other
// bodies the build holds. Bodies must draw from stimulus and not call $urandom, because the
// simulator serves $urandom from the generator of the process it last started or woke. At
// time 0 that is the body started last, so code outside the body (the reseed below, for one)
// takes draws from it in one build and not in another.
bnp_random stimulus = new(64'h626F_6479_0000_0001);

function automatic void seed_streams(int seed);
  string test = "";
  void'($value$plusargs("test=%s", test));
  mem.stream.state = stream_seed(test, seed, "mem");
  lite.stream.state = stream_seed(test, seed, "lite");
  stimulus.state = stream_seed(test, seed, "body");
  void'($urandom(int'(stream_seed(test, seed, "shared"))));
endfunction

// The bus models draw first at a clock edge, so seeding at time 0 covers the bodies that read
// no settings too. The shared generator is reseeded as well, for any process outside the
// bench that calls $urandom.
initial begin
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  seed_streams(seed);
end

task automatic settings_from_plusargs();
  void'($value$plusargs("watchdog=%d", watchdog_limit));
endtask

// Bytes of a tenant's completion ring
function automatic range_t completion_ring(tenant_t info);
  range_t ring;
  ring.first = info.cring;
  ring.last = info.cring + addr_t'(16 * info.cring_size);
  return ring;
endfunction

// Loads <name>.mem and <name>.jobs from the run directory into the memory and the model
task automatic load_case(string name);
  list = new;
  clear_owners();
  if (mem.image.load({name, ".mem"}) <= 0 || list.load({name, ".jobs"}) <= 0) begin
    $fatal(1, "case %s could not be read", name);
  end
  if (list.lanes != LANES || list.streams != STREAMS) begin
    $fatal(1, "case %s is for %0d lanes and %0d streams", name, list.lanes, list.streams);
  end
  expected_image = mem.image.copy();
  model = new(LANES, STREAMS, expected_image);
  foreach (list.tenants[index]) skip_ranges.push_back(completion_ring(list.tenants[index]));
endtask

// CONFIG of this build, from the register header's fields and release
function automatic logic [31:0] config_value();
  return (regs("RELEASE_MAJOR") << regs("CONFIG_MAJOR_SHIFT")) |
      (regs("RELEASE_MINOR") << regs("CONFIG_MINOR_SHIFT")) |
      (regs("TENANTS") << regs("CONFIG_TENANTS_SHIFT")) |
      (STREAMS << regs("CONFIG_STREAMS_SHIFT")) |
      (LANES << regs("CONFIG_LANES_SHIFT"));
endfunction

task automatic check_identity();
  logic [31:0] value;
  lite.reg_read(regs("ID"), value);
  check(value == regs("ID_VALUE"), $sformatf("ID reads %h", value));
  lite.reg_read(regs("CONFIG"), value);
  check(value == config_value(), $sformatf("CONFIG reads %h, expected %h", value, config_value()));
  check(((value & regs("CONFIG_MAJOR_MASK")) >> regs("CONFIG_MAJOR_SHIFT")) == regs("RELEASE_MAJOR") &&
      ((value & regs("CONFIG_MINOR_MASK")) >> regs("CONFIG_MINOR_SHIFT")) == regs("RELEASE_MINOR") &&
      ((value & regs("CONFIG_TENANTS_MASK")) >> regs("CONFIG_TENANTS_SHIFT")) == regs("TENANTS") &&
      ((value & regs("CONFIG_STREAMS_MASK")) >> regs("CONFIG_STREAMS_SHIFT")) == STREAMS &&
      ((value & regs("CONFIG_LANES_MASK")) >> regs("CONFIG_LANES_SHIFT")) == LANES,
      $sformatf("CONFIG %h does not decode with the header's field masks", value));
endtask

// One window over the tenant's space, weight, rings and interrupt enables
task automatic setup_tenant(tenant_t info, int weight = 4);
  int tenant = info.tenant;
  logic [31:0] enable;
  lite.reg_write(regs("WIN_BASE_LO", tenant, 0), 32'(info.window_base) & 32'hFFFF_FFC0);
  lite.reg_write(regs("WIN_BASE_HI", tenant, 0), 32'(info.window_base >> 32) & 32'hFF);
  lite.reg_write(regs("WIN_LIMIT_LO", tenant, 0), 32'(info.window_limit) & 32'hFFFF_FFC0);
  lite.reg_write(regs("WIN_LIMIT_HI", tenant, 0),
                 (32'(info.window_limit >> 32) & 32'hFF) | regs("WIN_READ_EN") | regs("WIN_WRITE_EN"));
  lite.reg_write(regs("WEIGHT", tenant), 32'(weight) | (32'((65536 + weight / 2) / weight) << regs("WEIGHT_RWEIGHT_SHIFT")));
  lite.reg_write(tenant_reg(tenant, "DRING_BASE_LO"), 32'(info.dring) & 32'hFFFF_FFC0);
  lite.reg_write(tenant_reg(tenant, "DRING_BASE_HI"), 32'(info.dring >> 32) & 32'hFF);
  lite.reg_write(tenant_reg(tenant, "DRING_SIZE"), 32'(info.dring_size));
  lite.reg_write(tenant_reg(tenant, "CRING_BASE_LO"), 32'(info.cring) & 32'hFFFF_FFC0);
  lite.reg_write(tenant_reg(tenant, "CRING_BASE_HI"), 32'(info.cring >> 32) & 32'hFF);
  lite.reg_write(tenant_reg(tenant, "CRING_SIZE"), 32'(info.cring_size));
  lite.reg_write(tenant_reg(tenant, "INT_ENABLE"), regs("INT_CPL") | regs("INT_ERR"));
  lite.reg_read(regs("TENANT_ENABLE"), enable);
  lite.reg_write(regs("TENANT_ENABLE"), enable | (32'd1 << tenant));
endtask

task automatic setup_all_tenants();
  foreach (list.tenants[index]) setup_tenant(list.tenants[index], 2 + 2 * index);
endtask

// Rings the doorbell past every job of the batch for each tenant
task automatic post_batch(int batch);
  for (int tenant = 0; tenant < 16; tenant++) begin
    int last = -1;
    foreach (list.jobs[index]) begin
      if (list.jobs[index].tenant == tenant && list.jobs[index].batch == batch) last = list.jobs[index].slot;
    end
    if (last >= 0) begin
      tail[tenant] = last + 1;
      lite.reg_write(tenant_reg(tenant, "DRING_TAIL"), 32'(tail[tenant]));
    end
  end
endtask

function automatic int batch_jobs(int batch, output logic [15:0] mask);
  int count = 0;
  mask = '0;
  foreach (list.jobs[index]) begin
    if (list.jobs[index].batch == batch) begin
      count++;
      mask[list.jobs[index].tenant] = 1;
    end
  end
  return count;
endfunction

// Address of a slot of a tenant's completion ring
function automatic addr_t record_slot(int tenant, int slot);
  return list.tenants[list.find_tenant(tenant)].cring + addr_t'(16 * slot);
endfunction

// The record in a slot of a tenant's completion ring
function automatic cpl_t record_at(int tenant, int slot);
  cpl_t record;
  addr_t addr = record_slot(tenant, slot);
  record.job_id = int'(mem.image.read_le(addr, 4));
  record.status = int'(mem.image.read_le(addr + 4, 1));
  record.field = int'(mem.image.read_le(addr + 5, 1));
  record.layer = int'(mem.image.read_le(addr + 6, 1));
  record.frame = int'(mem.image.read_le(addr + 7, 1));
  return record;
endfunction

// Reads the new records of a tenant from its ring and frees them
task automatic take_records(int tenant);
  logic [31:0] producer;
  logic [31:0] readback;
  int info = list.find_tenant(tenant);
  int size = list.tenants[info].cring_size;
  lite.reg_write(tenant_reg(tenant, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
  lite.reg_read(tenant_reg(tenant, "CRING_PROD"), producer);
  while (consumed[tenant] != int'(producer)) begin
    addr_t base = record_slot(tenant, consumed[tenant]);
    cpl_t record = record_at(tenant, consumed[tenant]);
    check(mem.image.read_le(base + 8, 8) == 0, $sformatf("reserved bytes of record %0h", record.job_id));
    check(!got_records.exists(record.job_id), $sformatf("second record for job %0h", record.job_id));
    got_records[record.job_id] = record;
    if (record.status != ST_OK) expect_err_status(tenant, regs("ERR_JOB_ERROR"));
    consumed[tenant] = (consumed[tenant] + 1) % size;
  end
  lite.reg_write(tenant_reg(tenant, "CRING_CONS"), 32'(consumed[tenant]));

  // A consumer index that is dropped reads back unchanged and sets CONS_RANGE
  lite.reg_read(tenant_reg(tenant, "CRING_CONS"), readback);
  check(readback == 32'(consumed[tenant]), $sformatf("CRING_CONS of tenant %0d reads %0d after a write of %0d", tenant,
                                                     readback, consumed[tenant]));
endtask

// Waits for the given number of new records over the tenants in the mask
task automatic collect(logic [15:0] mask, int count, longint limit);
  longint start = cycle;
  int target = got_records.size() + count;
  while (got_records.size() < target) begin
    int tenant;
    irq_mon.wait_any(mask, limit - (cycle - start), tenant);
    if (tenant < 0) $fatal(1, "%0d of %0d completions after %0d cycles", got_records.size(), target, cycle - start);
    take_records(tenant);
  end
endtask

task automatic run_reference(int batch);
  foreach (list.jobs[index]) begin
    if (list.jobs[index].batch == batch) begin
      cpl_t record = model.run_job(list.jobs[index].desc);
      want_records[record.job_id] = record;
      want_charge[list.jobs[index].tenant] += model.charge;
      want_jobs[list.jobs[index].tenant]++;
    end
  end
endtask

task automatic check_counter(int tenant, string name, longint want);
  longint unsigned value;
  lite.reg_read64(tenant_reg(tenant, name), value);
  check(value == longint'(want), $sformatf("%s of tenant %0d reads %0d, expected %0d", name, tenant, value, want));
endtask

// Records, the image outside the rings, the counters and the monitors
task automatic check_results();
  int mismatches;
  foreach (want_records[job_id]) begin
    cpl_t want = want_records[job_id];
    check(want.status == ST_OK, $sformatf("reference model ended job %0h with status %0d field %0h", job_id,
                                          want.status, want.field));
    if (!got_records.exists(job_id)) begin
      check(0, $sformatf("no completion for job %0h", job_id));
    end else begin
      cpl_t got = got_records[job_id];
      check(got == want, $sformatf("job %0h completed %0d/%0h/%0d/%0d, expected %0d/%0h/%0d/%0d", job_id,
                                   got.status, got.field, got.layer, got.frame, want.status, want.field,
                                   want.layer, want.frame));
    end
  end
  check(got_records.size() == want_records.size(), $sformatf("%0d records for %0d jobs", got_records.size(),
                                                             want_records.size()));
  check(completion_writes >= longint'(want_records.size()), $sformatf("%0d completion writes for %0d records",
                                                                     completion_writes, want_records.size()));
  mismatches = compare_images(mem.image, expected_image, skip_ranges);
  check(mismatches == 0, $sformatf("%0d bytes of memory differ from the reference model", mismatches));
  foreach (list.tenants[index]) begin
    logic [31:0] value;
    int tenant = list.tenants[index].tenant;
    lite.reg_read(tenant_reg(tenant, "ERR_STATUS"), value);
    check(value == 0, $sformatf("ERR_STATUS of tenant %0d reads %h", tenant, value));
    lite.reg_read(tenant_reg(tenant, "DRING_HEAD"), value);
    check(value == 32'(tail[tenant]), $sformatf("DRING_HEAD of tenant %0d reads %0d", tenant, value));
    check_counter(tenant, "ARRAY_CYCLES_LO", want_charge[tenant]);
    check_counter(tenant, "JOBS_LO", want_jobs[tenant]);
    check_counter(tenant, "ERRORS_LO", 0);
    check_counter(tenant, "DENIALS_LO", 0);
  end
  check_err_status("check_results");
  check(mem.protocol_errors == 0, "AXI4 protocol errors");
  check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
  check(irq_mon.errors == 0, "interrupt errors");
endtask

// Every batch in turn, then the comparison
task automatic run_case(longint limit_per_batch);
  int batch = 0;
  setup_all_tenants();
  irq_mon.allowed = '0;
  foreach (list.tenants[index]) irq_mon.allowed[list.tenants[index].tenant] = 1;
  forever begin
    logic [15:0] mask;
    int count = batch_jobs(batch, mask);
    if (count == 0) break;
    post_batch(batch);
    collect(mask, count, limit_per_batch);
    run_reference(batch);
    batch++;
  end
  check_results();
endtask

task automatic finish(string name);
  check_err_status(name);
  check(lite.response_errors == 0, $sformatf("%0d AXI4-Lite writes answered other than expected",
                                             lite.response_errors));
  $display("%s: %0d bursts checked against %0d window settings, %0d outside, %0d with a wrong ID", name,
           bursts_checked, windows_seen.size(), firewall_breaches, id_breaches);
  $display("%s: %0d tenant cycles with INT_ENABLE zero, %0d reads of STATUS.IDLE checked", name,
           masked_irq_cycles, idle_reads_checked);
  report_clients(name);
  if (errors != 0) $fatal(1, "%0d checks failed", errors);
  $display("PASS %s", name);
  $finish;
endtask
