// AXI4-Lite master with random address/data skew and response back-pressure
module bnp_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [16:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [16:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);
  import bnp_tb_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  int skew_max = 3;
  int backpressure_max = 3;
  int timeout = 10_000;
  bit busy = 0;
  longint cycle = 0;
  longint writes = 0;
  longint reads = 0;
  longint protocol_errors = 0;
  longint response_errors = 0;
  longint last_write_cycle = 0;
  // Set by write_read when the write's B rose before the read's R
  bit write_answered_first = 0;

  logic b_held;
  logic r_held;
  logic [1:0] b_payload;
  logic [33:0] r_payload;
  bit write_open = 0;
  bit read_open = 0;
  bit reset_seen = 0;
  logic previous_rst_n = 0;
  // Skews and back-pressure come from this stream, drawn once the access holds the port, so
  // they follow the order of the accesses and not the order the callers were woken in
  bnp_random stream = new(64'h6C69_7465_0000_0001);

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awprot = 0;
    arprot = 0;
    b_held = 0;
    r_held = 0;
  end

  function automatic void violation(string what);
    protocol_errors++;
    $error("AXI4-Lite master: %s at cycle %0d", what, cycle);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    previous_rst_n <= rst_n;
    if (!rst_n) reset_seen <= 1;
  end

  // Response rules of the slave, whose outputs mean nothing before its first reset
  always @(posedge clk) begin
    if (!reset_seen) begin
      b_held <= 0;
      r_held <= 0;
    end else begin
      slave_rules();
    end
  end

  task automatic slave_rules();
    if (b_held && (!bvalid || bresp != b_payload)) violation("B changed before ready");
    if (r_held && (!rvalid || {rdata, rresp} != r_payload)) violation("R changed before ready");
    if (bvalid && !bready && !write_open) violation("B without a write");
    if (rvalid && !rready && !read_open) violation("R without a read");
    if (!rst_n && !previous_rst_n && (bvalid || rvalid)) violation("response during reset");
    b_held <= bvalid && !bready;
    r_held <= rvalid && !rready;
    b_payload <= bresp;
    r_payload <= {rdata, rresp};
  endtask

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      2'b00: return "OKAY";
      2'b01: return "EXOKAY";
      2'b10: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic int pick(int limit);
    return limit > 0 ? int'(stream.range(limit)) : 0;
  endfunction

  // Signals change on the falling edge, so the slave samples them cleanly on the rising edge.
  // With immediate set the caller is already at a falling edge and the request goes out at once.
  longint parked_time = -1;

  task automatic sync(bit immediate);
    if (!immediate && $time != parked_time) @(negedge clk);
  endtask

  task automatic write(input logic [16:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobe = 4'hF, input bit immediate = 0, input logic [1:0] want = OKAY);
    int aw_delay;
    int w_delay;
    int b_delay;
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    wait (!busy);
    busy = 1;
    aw_delay = immediate ? 0 : pick(skew_max);
    w_delay = immediate ? 0 : pick(skew_max);
    b_delay = immediate ? 0 : pick(backpressure_max);
    write_open = 1;
    sync(immediate);
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        awvalid = 1;
        awaddr = addr;
      end
      if (!w_done && w_delay == 0) begin
        wvalid = 1;
        wdata = data;
        wstrb = strobe;
      end
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 0;
      if (w_done) wvalid = 0;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite write to %h not accepted", addr);
    end
    last_write_cycle = cycle;
    while (1) begin
      if (b_delay == 0) bready = 1;
      else b_delay--;
      @(posedge clk);
      if (bvalid && bready) break;
      @(negedge clk);
      if (++waited > timeout) $fatal(1, "AXI4-Lite write to %h not answered", addr);
    end
    resp = bresp;
    if (resp != want) begin
      response_errors++;
      $error("AXI4-Lite write of %h (strobes %b) to %h answered %s, expected %s", data, strobe, addr,
             resp_name(resp), resp_name(want));
    end
    @(negedge clk);
    bready = 0;
    parked_time = $time;
    write_open = 0;
    writes++;
    busy = 0;
  endtask

  task automatic read(input logic [16:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      input bit immediate = 0);
    int ar_delay;
    int r_delay;
    int waited = 0;
    wait (!busy);
    busy = 1;
    ar_delay = immediate ? 0 : pick(skew_max);
    r_delay = immediate ? 0 : pick(backpressure_max);
    read_open = 1;
    sync(immediate);
    repeat (ar_delay) @(negedge clk);
    arvalid = 1;
    araddr = addr;
    while (1) begin
      @(posedge clk);
      if (arready) break;
      if (++waited > timeout) $fatal(1, "AXI4-Lite read of %h not accepted", addr);
    end
    @(negedge clk);
    arvalid = 0;
    while (1) begin
      if (r_delay == 0) rready = 1;
      else r_delay--;
      @(posedge clk);
      if (rvalid && rready) break;
      @(negedge clk);
      if (++waited > timeout) $fatal(1, "AXI4-Lite read of %h not answered", addr);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 0;
    parked_time = $time;
    read_open = 0;
    reads++;
    busy = 0;
  endtask

  // A write and a read open together. AW, W and AR go out after their own delays in cycles, so
  // either of AW and W can lead and the read can come before, between or after them. The slave
  // must answer in the order it accepted the two, where the write counts as accepted when both
  // AW and W are, and must answer neither before it is accepted. Accepted in one cycle, they
  // may be answered in either order. The cycles of acceptance come back in write_taken and
  // read_taken, counted from the start of the access.
  task automatic write_read(input logic [16:0] write_addr, input logic [31:0] write_data, input logic [3:0] strobe,
                            input logic [16:0] read_addr, input int aw_delay, input int w_delay, input int ar_delay,
                            output logic [1:0] write_resp, output logic [31:0] read_data,
                            output logic [1:0] read_resp, output int write_taken, output int read_taken);
    int b_delay;
    int r_delay;
    int aw_taken = -1;
    int w_taken = -1;
    int b_first = -1;
    int r_first = -1;
    bit b_done = 0;
    bit r_done = 0;
    int step = 0;
    wait (!busy);
    busy = 1;
    b_delay = pick(backpressure_max);
    r_delay = pick(backpressure_max);
    write_taken = -1;
    read_taken = -1;
    write_open = 1;
    read_open = 1;
    sync(0);
    while (!(b_done && r_done)) begin
      if (aw_taken < 0 && step >= aw_delay) begin
        awvalid = 1;
        awaddr = write_addr;
      end
      if (w_taken < 0 && step >= w_delay) begin
        wvalid = 1;
        wdata = write_data;
        wstrb = strobe;
      end
      if (read_taken < 0 && step >= ar_delay) begin
        arvalid = 1;
        araddr = read_addr;
      end
      if (!b_done && write_taken >= 0 && step >= write_taken + b_delay) bready = 1;
      if (!r_done && read_taken >= 0 && step >= read_taken + r_delay) rready = 1;
      @(posedge clk);
      if (bvalid && b_first < 0) b_first = step;
      if (rvalid && r_first < 0) r_first = step;
      if (bvalid && !b_done && write_taken < 0) violation("B before its write was accepted");
      if (rvalid && !r_done && read_taken < 0) violation("R before its read was accepted");
      if (bvalid && bready) begin
        b_done = 1;
        write_resp = bresp;
      end
      if (rvalid && rready) begin
        r_done = 1;
        read_data = rdata;
        read_resp = rresp;
      end
      if (awvalid && awready) aw_taken = step;
      if (wvalid && wready) w_taken = step;
      if (arvalid && arready) read_taken = step;
      if (aw_taken >= 0 && w_taken >= 0 && write_taken < 0) write_taken = step;
      @(negedge clk);
      if (aw_taken >= 0) awvalid = 0;
      if (w_taken >= 0) wvalid = 0;
      if (read_taken >= 0) arvalid = 0;
      if (b_done) bready = 0;
      if (r_done) rready = 0;
      if (++step > timeout) $fatal(1, "AXI4-Lite write to %h with read of %h not finished", write_addr, read_addr);
    end
    if (write_taken < read_taken && r_first < b_first) begin
      violation($sformatf("read of %h accepted after the write to %h but answered first", read_addr, write_addr));
    end
    if (read_taken < write_taken && b_first < r_first) begin
      violation($sformatf("write to %h accepted after the read of %h but answered first", write_addr, read_addr));
    end
    write_answered_first = (b_first < r_first);
    parked_time = $time;
    write_open = 0;
    read_open = 0;
    writes++;
    reads++;
    last_write_cycle = cycle;
    busy = 0;
  endtask

  // Register access by header name, failing on any response but the expected one
  task automatic reg_write(input int unsigned addr, input logic [31:0] data, input logic [1:0] want = OKAY);
    logic [1:0] resp;
    write(17'(addr), data, resp, 4'hF, 0, want);
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] data);
    logic [1:0] resp;
    read(17'(addr), data, resp);
    if (resp != OKAY) $error("read of %h answered %0d", addr, resp);
  endtask

  task automatic reg_read64(input int unsigned addr, output longint unsigned data);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 4, high);
    data = {high, low};
  endtask
endmodule
