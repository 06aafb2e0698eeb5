// Self-test of the AXI4-Lite master, the AXI4 memory and the interrupt monitor
module tb_axi_bfm;
  import bnp_tb_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  logic mem_rst_n = 0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2_000_000) begin
      $display("memory cycle %0d arready %0d peak %0d", mem.cycle, arready, mem.reads_peak);
      $display("bursts %0d beats %0d checked %0d rvalid %0d rready %0d q3 %0d", mem.read_bursts, mem.read_beats, data_checked, rvalid, rready, mem.read_queue[3].size());
      $display("reads open %0d, writes open %0d, memory %0d/%0d, awvalid %0d wvalid %0d arvalid %0d",
               reads_open, writes_open, mem.reads_outstanding, mem.writes_outstanding, awvalid, wvalid, arvalid);
      $fatal(1, "watchdog expired");
    end
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // AXI4-Lite master against the register file
  logic lite_awvalid, lite_awready, lite_wvalid, lite_wready, lite_bvalid, lite_bready;
  logic lite_arvalid, lite_arready, lite_rvalid, lite_rready;
  logic [16:0] lite_awaddr, lite_araddr;
  logic [2:0] lite_awprot, lite_arprot;
  logic [31:0] lite_wdata, lite_rdata;
  logic [3:0] lite_wstrb;
  logic [1:0] lite_bresp, lite_rresp;

  bnp_axil_master lite (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(lite_awvalid),
      .awready(lite_awready),
      .awaddr(lite_awaddr),
      .awprot(lite_awprot),
      .wvalid(lite_wvalid),
      .wready(lite_wready),
      .wdata(lite_wdata),
      .wstrb(lite_wstrb),
      .bvalid(lite_bvalid),
      .bready(lite_bready),
      .bresp(lite_bresp),
      .arvalid(lite_arvalid),
      .arready(lite_arready),
      .araddr(lite_araddr),
      .arprot(lite_arprot),
      .rvalid(lite_rvalid),
      .rready(lite_rready),
      .rdata(lite_rdata),
      .rresp(lite_rresp)
  );

  axil_regfile regfile (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(lite_awvalid),
      .awready(lite_awready),
      .awaddr(lite_awaddr),
      .wvalid(lite_wvalid),
      .wready(lite_wready),
      .wdata(lite_wdata),
      .wstrb(lite_wstrb),
      .bvalid(lite_bvalid),
      .bready(lite_bready),
      .bresp(lite_bresp),
      .arvalid(lite_arvalid),
      .arready(lite_arready),
      .araddr(lite_araddr),
      .rvalid(lite_rvalid),
      .rready(lite_rready),
      .rdata(lite_rdata),
      .rresp(lite_rresp)
  );

  // AXI4 memory against a random master
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready, rvalid, rready, rlast;
  logic [3:0] awid, bid, arid, rid, awcache, arcache;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  bnp_axi_mem mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast)
  );

  // Interrupt monitor on a driven pattern
  logic [15:0] irq = '0;

  bnp_irq_mon irq_mon (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq)
  );

  // Random master state
  typedef struct {
    addr_t addr;
    int len;
    longint issued;
    int beat;
  } pending_t;

  pending_t read_pending[16][$];
  pending_t write_pending[16][$];
  bnp_mem_image shadow = new;
  int reads_open = 0;
  int writes_open = 0;
  int read_ready_pct = 100;
  int write_ready_pct = 100;
  longint first_beat_latency_min = 1 << 30;
  longint first_beat_latency_max = 0;
  longint read_errors_seen = 0;
  longint write_errors_seen = 0;
  longint data_checked = 0;
  bit check_data = 1;
  addr_t error_first = '1;
  addr_t error_last = 0;

  initial begin
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awsize = 6;
    arsize = 6;
    awburst = 1;
    arburst = 1;
    awcache = 4'b0011;
    arcache = 4'b0011;
    awprot = 0;
    arprot = 0;
  end

  // Responses, checked against the shadow image
  always @(posedge clk) begin
    if (rvalid && rready) begin
      pending_t head;
      if (read_pending[rid].size() == 0) begin
        check(0, $sformatf("read data on idle ID %0d", rid));
      end else begin
        head = read_pending[rid][0];
        if (head.beat == 0) begin
          if (cycle - head.issued < first_beat_latency_min) first_beat_latency_min = cycle - head.issued;
          if (cycle - head.issued > first_beat_latency_max) first_beat_latency_max = cycle - head.issued;
        end
        check(rlast == (head.beat == head.len), $sformatf("RLAST %0d on beat %0d of %0d", rlast, head.beat, head.len + 1));
        if (rresp != 0) begin
          read_errors_seen++;
          check(head.addr + addr_t'(64 * head.beat) >= error_first &&
                head.addr + addr_t'(64 * head.beat) <= error_last || mem.error_read_beat != 0,
                $sformatf("error response outside the error range at %h", head.addr));
        end else if (check_data) begin
          check(rdata == shadow.get_line((head.addr >> 6) + addr_t'(head.beat)),
                $sformatf("read data at %h beat %0d", head.addr, head.beat));
          data_checked++;
        end
        read_pending[rid][0].beat++;
        if (rlast) begin
          void'(read_pending[rid].pop_front());
          reads_open--;
        end
      end
    end
    if (bvalid && bready) begin
      if (write_pending[bid].size() == 0) begin
        check(0, $sformatf("write response on idle ID %0d", bid));
      end else begin
        void'(write_pending[bid].pop_front());
        writes_open--;
        if (bresp != 0) write_errors_seen++;
      end
    end
    rready <= $urandom_range(99) < read_ready_pct;
    bready <= $urandom_range(99) < write_ready_pct;
  end

  function automatic addr_t random_burst_addr(addr_t base, int span_lines, int len);
    addr_t addr;
    do begin
      addr = base + addr_t'(64 * $urandom_range(span_lines - 1));
    end while ((addr >> 12) != ((addr + addr_t'(64 * len)) >> 12));
    return addr;
  endfunction

  // The random master drives on the falling edge
  longint parked_time = -1;

  task automatic sync();
    if ($time != parked_time) @(negedge clk);
  endtask

  task automatic issue_read(int id, addr_t addr, int len);
    pending_t entry;
    wait (reads_open < 32);
    sync();
    arvalid = 1;
    arid = 4'(id);
    araddr = 40'(addr);
    arlen = 8'(len);
    do @(posedge clk); while (!arready);
    entry.addr = addr;
    entry.len = len;
    entry.issued = cycle;
    entry.beat = 0;
    read_pending[id].push_back(entry);
    reads_open++;
    @(negedge clk);
    arvalid = 0;
    parked_time = $time;
  endtask

  // Address, then every beat back to back. The shadow takes the data at once, because no
  // line is read while its write is open.
  task automatic issue_write(int id, addr_t addr, int len, bit update_shadow, bit zero_strobes = 0,
                             bit drop_last = 0);
    pending_t entry;
    wait (writes_open < 16);
    sync();
    awvalid = 1;
    awid = 4'(id);
    awaddr = 40'(addr);
    awlen = 8'(len);
    do @(posedge clk); while (!awready);
    entry.addr = addr;
    entry.len = len;
    entry.issued = cycle;
    entry.beat = 0;
    write_pending[id].push_back(entry);
    writes_open++;
    @(negedge clk);
    awvalid = 0;
    for (int beat = 0; beat <= len; beat++) begin
      line_t data;
      logic [63:0] strobe = zero_strobes ? '0 : {$urandom, $urandom};
      for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom;
      wvalid = 1;
      wdata = data;
      wstrb = strobe;
      wlast = beat == len && !drop_last;
      if (update_shadow) shadow.write_line((addr >> 6) + addr_t'(beat), data, strobe);
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 0;
    parked_time = $time;
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while (reads_open != 0 || writes_open != 0) begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "memory left %0d reads and %0d writes open", reads_open, writes_open);
    end
  endtask

  // Each line is written once, then read back in random bursts on every ID
  task automatic memory_traffic(addr_t base, int lines, int bursts);
    addr_t line_addr = base;
    int written = 0;
    while (written < lines) begin
      int len = $urandom_range(15);
      if (written + len + 1 > lines) len = lines - written - 1;
      if (((line_addr >> 12) != ((line_addr + addr_t'(64 * len)) >> 12))) len = int'((4096 - (line_addr & 4095)) / 64) - 1;
      issue_write($urandom_range(6), line_addr, len, 1);
      line_addr += addr_t'(64 * (len + 1));
      written += len + 1;
    end
    drain(100_000);
    for (int index = 0; index < bursts; index++) begin
      int len = $urandom_range(15);
      issue_read($urandom_range(6), random_burst_addr(base, lines + 64, len), len);
    end
    drain(200_000);
  endtask

  task automatic test_lite();
    logic [31:0] model[16];
    logic [31:0] data;
    logic [1:0] resp;
    foreach (model[index]) model[index] = 0;

    // First cycle after reset
    @(negedge clk);
    rst_n = 1;
    lite.write(17'h8, 32'hA5A5_0001, resp, 4'hF, 1);
    check(resp == 0, "write in the first cycle after reset");
    model[2] = 32'hA5A5_0001;

    for (int index = 0; index < 400; index++) begin
      logic [16:0] addr = 17'(4 * $urandom_range(20));
      if (index % 3 == 0) begin
        logic [31:0] value = $urandom;
        logic [3:0] strobe = 4'($urandom);
        lite.write(addr, value, resp, strobe, 0, addr < 17'h40 ? 2'b00 : 2'b10);
        check(resp == (addr < 17'h40 ? 2'b00 : 2'b10), $sformatf("write response %0d at %h", resp, addr));
        if (addr < 17'h40) begin
          for (int lane = 0; lane < 4; lane++) if (strobe[lane]) model[addr[5:2]][8*lane+:8] = value[8*lane+:8];
        end
      end else begin
        lite.read(addr, data, resp);
        check(resp == (addr < 17'h40 ? 2'b00 : 2'b10), $sformatf("read response %0d at %h", resp, addr));
        check(data == (addr < 17'h40 ? model[addr[5:2]] : 0), $sformatf("read %h at %h", data, addr));
      end
    end
    check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
    check(lite.writes > 100 && lite.reads > 200, "AXI4-Lite traffic too small");
  endtask

  task automatic test_header();
    check(regs("ID") == 0, "ID offset");
    check(regs("ID_VALUE") == 32'h5550_4E42, "ID value");
    check(regs("QUANTUM") == 'h00C, "QUANTUM offset");
    check(regs("TENANT_PAGE", 3) == 'h4000, "page of tenant 3");
    check(regs("WEIGHT", 5) == 'h054, "WEIGHT of tenant 5");
    check(regs("BUCKET_DEPTH", 2) == 'h094, "BUCKET_DEPTH of tenant 2");
    check(regs("WIN_LIMIT_HI", 2, 3) == 'h1BC, "window 3 of tenant 2");
    check(tenant_reg(0, "DRING_TAIL") == 'h1010, "DRING_TAIL of tenant 0");
    check(tenant_reg(15, "DENIALS_LO") == 'h10078, "DENIALS of tenant 15");
  endtask

  task automatic test_memory();
    int errors_before;

    // Random latency and back-pressure on every channel
    @(negedge clk);
    mem_rst_n = 1;
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    read_ready_pct = 70;
    write_ready_pct = 70;
    memory_traffic(40'h12_3456_0000, 600, 300);
    $display("random traffic done at cycle %0d", cycle);
    check(data_checked > 2000, $sformatf("only %0d beats checked", data_checked));
    check(mem.interleaved_beats > 0, "read data of different IDs never interleaved");
    check(mem.reads_peak > 4, $sformatf("read peak %0d", mem.reads_peak));
    check(first_beat_latency_max > 200, $sformatf("largest latency %0d", first_beat_latency_max));
    check(mem.read_lengths[0][15] + mem.read_lengths[3][15] > 0, "no 16-beat read on IDs 0 and 3");

    // Fixed latency with a ready master
    mem.clear_counts();
    mem.latency_min = 256;
    mem.latency_max = 256;
    mem.backpressure_pct = 0;
    read_ready_pct = 100;
    first_beat_latency_min = 1 << 30;
    memory_traffic(40'h80_0000_1000, 64, 40);
    $display("fixed-latency traffic done at cycle %0d", cycle);
    check(first_beat_latency_min >= 256, $sformatf("first beat after %0d cycles", first_beat_latency_min));

    // Error injection by range and by beat count
    mem.latency_min = 1;
    mem.latency_max = 20;
    error_first = 40'h80_0000_1400;
    error_last = 40'h80_0000_17FF;
    mem.add_error_range(error_first, error_last, 0, 2'b10);
    mem.add_error_range(error_first, error_last, 1, 2'b11);
    errors_before = mem.error_responses;
    issue_read(1, 40'h80_0000_1380, 7);
    issue_write(2, 40'h80_0000_1400, 3, 0);
    drain(10_000);
    check(read_errors_seen == 6, $sformatf("%0d read beats with errors", read_errors_seen));
    check(write_errors_seen == 1, "write error response");
    mem.error_ranges.delete();
    check_data = 1;
    issue_read(4, 40'h80_0000_1400, 3);
    drain(10_000);
    mem.error_read_beat = mem.read_beats + 3;
    issue_read(5, 40'h80_0000_1000, 3);
    drain(10_000);
    check(read_errors_seen == 7, "error on the counted beat");
    mem.error_read_beat = 0;

    // The checker must notice a 4 KB crossing, a long burst and a misplaced WLAST
    mem.strict = 0;
    errors_before = mem.protocol_errors;
    issue_read(0, 40'h80_0000_1FC0, 1);
    issue_read(0, 40'h80_0000_2000, 16);
    issue_write(0, 40'h80_0000_3000, 0, 0, 1, 1);
    drain(10_000);
    check(mem.protocol_errors == errors_before + 3, $sformatf("%0d violations seen for 3 bad bursts", mem.protocol_errors - errors_before));
    mem.strict = 1;

    // Master side stops accepting while the memory keeps its responses
    read_ready_pct = 0;
    write_ready_pct = 0;
    issue_read(3, 40'h12_3456_0000, 15);
    issue_write(5, 40'h12_3457_0000, 1, 1, 1);
    repeat (600) @(posedge clk);
    check(rvalid && bvalid, "responses held while the master is not ready");
    read_ready_pct = 100;
    write_ready_pct = 100;
    drain(10_000);

    // Memory reset drops pending work and keeps the image
    issue_read(3, 40'h12_3456_0000, 3);
    @(negedge clk);
    mem_rst_n = 0;
    repeat (3) @(negedge clk);
    mem_rst_n = 1;
    read_pending[3].delete();
    reads_open = 0;
    check(mem.reads_outstanding == 0, "reads kept over a memory reset");
    repeat (400) @(posedge clk);
    memory_traffic(40'h12_3456_0000, 0, 50);
  endtask

  task automatic test_irq();
    int tenant;
    bit seen;
    irq_mon.allowed = 16'h0005;
    @(negedge clk);
    irq = 16'h0004;
    irq_mon.wait_any(16'h0005, 10, tenant);
    check(tenant == 2, "interrupt of tenant 2 seen");
    irq_mon.wait_high(0, 10, seen);
    check(!seen, "no interrupt of tenant 0");
    @(negedge clk);
    irq = 0;
    @(posedge clk);
    check(irq_mon.rises[2] == 1 && irq_mon.errors == 0, "one rise counted");
  endtask

  initial begin
    int seed = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    test_header();
    test_lite();
    $display("register file done at cycle %0d", cycle);
    test_irq();
    test_memory();
    check(mem.protocol_errors == 3, "unexpected memory protocol errors");
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("memory: %0d read bursts, %0d write bursts, peak %0d reads %0d writes, %0d beats checked",
             mem.read_bursts, mem.write_bursts, mem.reads_peak, mem.writes_peak, data_checked);
    $display("PASS axi_bfm");
    $finish;
  end
endmodule
