// AXI4 memory of 512-bit lines for the gate-level bench, fixed latency and fixed back-pressure
module bnp_gate_mem #(
    parameter LINES = 4096,
    parameter LATENCY = 6,
    parameter DEPTH = 64
) (
    input clk,
    input rst_n,

    input              awvalid,
    output reg         awready = 1'b0,
    input      [  3:0] awid,
    input      [ 39:0] awaddr,
    input      [  7:0] awlen,
    input      [  2:0] awsize,
    input      [  1:0] awburst,
    input              wvalid,
    output reg         wready = 1'b0,
    input      [511:0] wdata,
    input      [ 63:0] wstrb,
    input              wlast,
    output reg         bvalid = 1'b0,
    input              bready,
    output reg [  3:0] bid = 4'd0,
    output reg [  1:0] bresp = 2'd0,
    input              arvalid,
    output reg         arready = 1'b0,
    input      [  3:0] arid,
    input      [ 39:0] araddr,
    input      [  7:0] arlen,
    input      [  2:0] arsize,
    input      [  1:0] arburst,
    output reg         rvalid = 1'b0,
    input              rready,
    output reg [  3:0] rid = 4'd0,
    output reg [511:0] rdata = 512'd0,
    output reg [  1:0] rresp = 2'd0,
    output reg         rlast = 1'b0
);

  localparam SLVERR = 2'b10;

  reg [511:0] lines[0:LINES-1];
  reg [39:0] image_base;
  reg [31:0] tick = 0;
  integer index;
  integer lane;

  // Image
  initial begin
    for (index = 0; index < LINES; index = index + 1) lines[index] = 512'd0;
    image_base = 40'd0;
    if (!$value$plusargs("image_base=%h", image_base)) $fatal(1, "FAIL: no +image_base");
    $readmemh("gate_mem.hex", lines);
  end

  function in_image(input [39:0] addr, input [7:0] len);
    in_image = addr >= image_base && addr + 64 * (len + 1) <= image_base + 64 * LINES;
  endfunction

  // Master's outputs as they stand before the coming edge
  reg awvalid_s, wvalid_s, wlast_s, bready_s, arvalid_s, rready_s;
  reg [3:0] awid_s, arid_s;
  reg [39:0] awaddr_s, araddr_s;
  reg [7:0] awlen_s, arlen_s;
  reg [2:0] awsize_s, arsize_s;
  reg [1:0] awburst_s, arburst_s;
  reg [511:0] wdata_s;
  reg [63:0] wstrb_s;

  always @(negedge clk) begin
    awvalid_s <= awvalid;
    awid_s <= awid;
    awaddr_s <= awaddr;
    awlen_s <= awlen;
    awsize_s <= awsize;
    awburst_s <= awburst;
    wvalid_s <= wvalid;
    wdata_s <= wdata;
    wstrb_s <= wstrb;
    wlast_s <= wlast;
    bready_s <= bready;
    arvalid_s <= arvalid;
    arid_s <= arid;
    araddr_s <= araddr;
    arlen_s <= arlen;
    arsize_s <= arsize;
    arburst_s <= arburst;
    rready_s <= rready;
  end

  // Request queues: read addresses, write addresses, write responses
  reg [39:0] ar_addr[0:DEPTH-1];
  reg [7:0] ar_len[0:DEPTH-1];
  reg [3:0] ar_id[0:DEPTH-1];
  reg [31:0] ar_due[0:DEPTH-1];
  integer ar_head = 0, ar_count = 0, r_beat = 0;

  reg [39:0] aw_addr[0:DEPTH-1];
  reg [7:0] aw_len[0:DEPTH-1];
  reg [3:0] aw_id[0:DEPTH-1];
  integer aw_head = 0, aw_count = 0, w_beat = 0;

  reg [3:0] b_id[0:DEPTH-1];
  reg [1:0] b_resp[0:DEPTH-1];
  reg [31:0] b_due[0:DEPTH-1];
  integer b_head = 0, b_count = 0;
  reg aw_bad[0:DEPTH-1];

  // Address rules of the interface specification
  task check_address(input [39:0] addr, input [7:0] len, input [2:0] size, input [1:0] burst, input [8*5:1] port);
    begin
      if (addr[5:0] != 0 || size != 3'd6 || burst != 2'b01 || len > 8'd15 ||
          addr[39:12] != (addr + 64 * len) >> 12) begin
        $fatal(1, "FAIL: %0s burst at %h, len %0d, size %0d, burst %0d breaks the address rules at cycle %0d",
               port, addr, len, size, burst, tick);
      end
      if (!in_image(addr, len)) $display("ERROR: %0s burst at %h outside the memory image at cycle %0d", port, addr, tick);
    end
  endtask

  reg prev_arvalid = 1'b0, prev_arready = 1'b0, prev_awvalid = 1'b0, prev_awready = 1'b0;
  reg [56:0] prev_ar, prev_aw;
  integer errors = 0;

  always @(posedge clk) begin
    tick <= tick + 1;
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      ar_count = 0;
      aw_count = 0;
      b_count = 0;
      r_beat = 0;
      w_beat = 0;
      prev_arvalid <= 1'b0;
      prev_awvalid <= 1'b0;
    end else begin
      // Payload known while valid, and held until accepted
      if (arvalid_s === 1'b1 && ^{arid_s, araddr_s, arlen_s, arsize_s, arburst_s} === 1'bx)
        $fatal(1, "FAIL: m_axi_ar payload unknown while m_axi_arvalid is high at cycle %0d", tick);
      if (awvalid_s === 1'b1 && ^{awid_s, awaddr_s, awlen_s, awsize_s, awburst_s} === 1'bx)
        $fatal(1, "FAIL: m_axi_aw payload unknown while m_axi_awvalid is high at cycle %0d", tick);
      if (wvalid_s === 1'b1 && ^{wstrb_s, wlast_s} === 1'bx)
        $fatal(1, "FAIL: m_axi_wstrb or m_axi_wlast unknown while m_axi_wvalid is high at cycle %0d", tick);
      if (prev_arvalid && !prev_arready && (arvalid_s !== 1'b1 || prev_ar !== {arid_s, araddr_s, arlen_s, arsize_s, arburst_s}))
        $fatal(1, "FAIL: m_axi_ar dropped or changed before it was accepted at cycle %0d", tick);
      if (prev_awvalid && !prev_awready && (awvalid_s !== 1'b1 || prev_aw !== {awid_s, awaddr_s, awlen_s, awsize_s, awburst_s}))
        $fatal(1, "FAIL: m_axi_aw dropped or changed before it was accepted at cycle %0d", tick);
      prev_arvalid <= arvalid_s === 1'b1;
      prev_arready <= arready;
      prev_ar <= {arid_s, araddr_s, arlen_s, arsize_s, arburst_s};
      prev_awvalid <= awvalid_s === 1'b1;
      prev_awready <= awready;
      prev_aw <= {awid_s, awaddr_s, awlen_s, awsize_s, awburst_s};

      // Read address
      if (arvalid_s === 1'b1 && arready) begin
        check_address(araddr_s, arlen_s, arsize_s, arburst_s, "read");
        index = (ar_head + ar_count) % DEPTH;
        ar_addr[index] = araddr_s;
        ar_len[index] = arlen_s;
        ar_id[index] = arid_s;
        ar_due[index] = tick + LATENCY;
        ar_count = ar_count + 1;
      end

      // Read data, in order of the addresses
      if (rvalid && rready_s === 1'b1) begin
        rvalid <= 1'b0;
        if (rlast) begin
          ar_head = (ar_head + 1) % DEPTH;
          ar_count = ar_count - 1;
          r_beat = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if ((!rvalid || rready_s === 1'b1) && ar_count != 0 && ar_due[ar_head] <= tick && tick % 9 != 4) begin
        rvalid <= 1'b1;
        rid <= ar_id[ar_head];
        rlast <= r_beat == ar_len[ar_head];
        if (in_image(ar_addr[ar_head], ar_len[ar_head])) begin
          rdata <= lines[(ar_addr[ar_head]-image_base)/64+r_beat];
          rresp <= 2'b00;
        end else begin
          rdata <= 512'd0;
          rresp <= SLVERR;
          errors = errors + 1;
        end
      end

      // Write address
      if (awvalid_s === 1'b1 && awready) begin
        check_address(awaddr_s, awlen_s, awsize_s, awburst_s, "write");
        index = (aw_head + aw_count) % DEPTH;
        aw_addr[index] = awaddr_s;
        aw_len[index] = awlen_s;
        aw_id[index] = awid_s;
        aw_bad[index] = !in_image(awaddr_s, awlen_s);
        aw_count = aw_count + 1;
      end

      // Write data, only for an address already taken
      if (wvalid_s === 1'b1 && wready) begin
        if (wlast_s !== (w_beat == aw_len[aw_head]))
          $fatal(1, "FAIL: m_axi_wlast is %b on beat %0d of a %0d-beat burst at cycle %0d", wlast_s, w_beat,
                 aw_len[aw_head] + 1, tick);
        for (lane = 0; lane < 64; lane = lane + 1) begin
          if (wstrb_s[lane] && ^wdata_s[8*lane+:8] === 1'bx)
            $fatal(1, "FAIL: m_axi_wdata byte %0d unknown under its strobe at cycle %0d", lane, tick);
          if (wstrb_s[lane] && !aw_bad[aw_head])
            lines[(aw_addr[aw_head]-image_base)/64+w_beat][8*lane+:8] = wdata_s[8*lane+:8];
        end
        if (w_beat == aw_len[aw_head]) begin
          index = (b_head + b_count) % DEPTH;
          b_id[index] = aw_id[aw_head];
          b_resp[index] = aw_bad[aw_head] ? SLVERR : 2'b00;
          b_due[index] = tick + LATENCY;
          b_count = b_count + 1;
          if (aw_bad[aw_head]) errors = errors + 1;
          aw_head = (aw_head + 1) % DEPTH;
          aw_count = aw_count - 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end

      // Write response
      if (bvalid && bready_s === 1'b1) begin
        bvalid <= 1'b0;
        b_head = (b_head + 1) % DEPTH;
        b_count = b_count - 1;
      end
      if ((!bvalid || bready_s === 1'b1) && b_count != 0 && b_due[b_head] <= tick && tick % 11 != 7) begin
        bvalid <= 1'b1;
        bid <= b_id[b_head];
        bresp <= b_resp[b_head];
      end

      // Fixed back-pressure patterns
      arready <= ar_count < DEPTH - 1 && (tick + 1) % 5 != 2;
      awready <= aw_count < DEPTH - 1 && (tick + 1) % 7 != 4;
      wready <= aw_count != 0 && b_count < DEPTH - 1 && (tick + 1) % 6 != 1;
    end
  end

endmodule
