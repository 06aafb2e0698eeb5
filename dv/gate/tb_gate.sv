// Gate-level bench: one job from a register script, with every control output checked from reset
`timescale 1ns / 1ps

module tb_gate;

  localparam RESET_CYCLES = 10;
  localparam LINES = 4096;

  // Bench inputs are driven after each rising edge and the block's outputs are sampled at the
  // falling edge, so every check sees the values that the coming edge will see, with or
  // without delays in the netlist.
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg axi_rst_n = 1'b0;
  reg [31:0] cycle = 0;
  reg [31:0] watchdog = 400000;
  integer errors = 0;

  always #5 clk = ~clk;

  // Ports of the block
  reg s_axil_awvalid = 1'b0;
  reg [16:0] s_axil_awaddr = 17'd0;
  reg s_axil_wvalid = 1'b0;
  reg [31:0] s_axil_wdata = 32'd0;
  reg [3:0] s_axil_wstrb = 4'd0;
  reg s_axil_bready = 1'b0;
  reg s_axil_arvalid = 1'b0;
  reg [16:0] s_axil_araddr = 17'd0;
  reg s_axil_rready = 1'b0;
  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [31:0] s_axil_rdata;

  wire m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast, m_axi_bvalid, m_axi_bready;
  wire m_axi_arvalid, m_axi_arready, m_axi_rvalid, m_axi_rready, m_axi_rlast;
  wire [3:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid, m_axi_awcache, m_axi_arcache;
  wire [39:0] m_axi_awaddr, m_axi_araddr;
  wire [7:0] m_axi_awlen, m_axi_arlen;
  wire [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  wire [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  wire [511:0] m_axi_wdata, m_axi_rdata;
  wire [63:0] m_axi_wstrb;
  wire [15:0] irq;

  bnp_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi_rst_n     (axi_rst_n),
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
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  bnp_gate_mem #(
      .LINES(LINES)
  ) mem (
      .clk    (clk),
      .rst_n  (axi_rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // Block outputs as they stand before the coming edge
  reg lite_awready_s, lite_wready_s, lite_bvalid_s, lite_arready_s, lite_rvalid_s;
  reg [1:0] lite_bresp_s, lite_rresp_s;
  reg [31:0] lite_rdata_s;
  reg m_awvalid_s, m_wvalid_s, m_bready_s, m_arvalid_s, m_rready_s;
  reg [15:0] irq_s;

  always @(negedge clk) begin
    lite_awready_s <= s_axil_awready;
    lite_wready_s <= s_axil_wready;
    lite_bvalid_s <= s_axil_bvalid;
    lite_bresp_s <= s_axil_bresp;
    lite_arready_s <= s_axil_arready;
    lite_rvalid_s <= s_axil_rvalid;
    lite_rresp_s <= s_axil_rresp;
    lite_rdata_s <= s_axil_rdata;
    m_awvalid_s <= m_axi_awvalid;
    m_wvalid_s <= m_axi_wvalid;
    m_bready_s <= m_axi_bready;
    m_arvalid_s <= m_axi_arvalid;
    m_rready_s <= m_axi_rready;
    irq_s <= irq;
  end

  // Reset and watchdog
  reg checking = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES - 1) begin
      rst_n <= 1'b1;
      axi_rst_n <= 1'b1;
      checking <= 1'b1;
    end
    if (cycle >= watchdog) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
    if (cycle % 100 == 0) begin
      $display("cycle %0d", cycle);
      $fflush;
    end
  end

  // Every control output known at every edge from the release edge on
  task known(input value, input [8*16:1] port);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        $display("FAIL: %0s is %b at cycle %0d", port, value, cycle);
        $fatal(1, "FAIL: control output unknown");
      end
    end
  endtask

  integer bit_index;

  always @(posedge clk) begin
    if (checking) begin
      known(lite_awready_s, "s_axil_awready");
      known(lite_wready_s, "s_axil_wready");
      known(lite_bvalid_s, "s_axil_bvalid");
      known(lite_arready_s, "s_axil_arready");
      known(lite_rvalid_s, "s_axil_rvalid");
      known(m_awvalid_s, "m_axi_awvalid");
      known(m_wvalid_s, "m_axi_wvalid");
      known(m_bready_s, "m_axi_bready");
      known(m_arvalid_s, "m_axi_arvalid");
      known(m_rready_s, "m_axi_rready");
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        if (irq_s[bit_index] !== 1'b0 && irq_s[bit_index] !== 1'b1) begin
          $display("FAIL: irq[%0d] is %b at cycle %0d", bit_index, irq_s[bit_index], cycle);
          $fatal(1, "FAIL: control output unknown");
        end
      end
      if (lite_bvalid_s && ^lite_bresp_s === 1'bx) $fatal(1, "FAIL: s_axil_bresp unknown at cycle %0d", cycle);
      if (lite_rvalid_s && ^lite_rresp_s === 1'bx) $fatal(1, "FAIL: s_axil_rresp unknown at cycle %0d", cycle);
    end
  end

  // AXI4-Lite master
  task lite_write(input [16:0] addr, input [31:0] data, output [1:0] resp);
    reg address_done, data_done;
    begin
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr <= addr;
      s_axil_wvalid <= 1'b1;
      s_axil_wdata <= data;
      s_axil_wstrb <= 4'hF;
      address_done = 1'b0;
      data_done = 1'b0;
      while (!(address_done && data_done)) begin
        @(posedge clk);
        if (s_axil_awvalid && lite_awready_s) begin
          address_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (s_axil_wvalid && lite_wready_s) begin
          data_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
      end
      s_axil_bready <= 1'b1;
      @(posedge clk);
      while (!lite_bvalid_s) @(posedge clk);
      resp = lite_bresp_s;
      s_axil_bready <= 1'b0;
    end
  endtask

  task lite_read(input [16:0] addr, output [31:0] data, output [1:0] resp);
    begin
      s_axil_arvalid <= 1'b1;
      s_axil_araddr <= addr;
      @(posedge clk);
      while (!lite_arready_s) @(posedge clk);
      s_axil_arvalid <= 1'b0;
      s_axil_rready <= 1'b1;
      @(posedge clk);
      while (!lite_rvalid_s) @(posedge clk);
      data = lite_rdata_s;
      resp = lite_rresp_s;
      s_axil_rready <= 1'b0;
    end
  endtask

  // Register script
  reg [8*128:1] text;
  reg [8*16:1] op;
  reg [31:0] field_a, field_b, field_c, field_d;
  reg [31:0] value;
  reg [1:0] resp;
  reg [31:0] start;
  reg [31:0] doorbell_cycle = 0;
  reg [31:0] irq_cycle = 0;
  integer script, count, line_number;

  // Fields on a script line, counted here because $sscanf counts differ between simulators
  function integer fields(input [8*128:1] line_text);
    integer position;
    reg [7:0] character;
    reg in_field;
    begin
      fields = 0;
      in_field = 1'b0;
      for (position = 128; position >= 1; position = position - 1) begin
        character = line_text[8*position-:8];
        if (character == " " || character == 8'h0a || character == 8'h0d || character == 8'h09 || character == 0) begin
          in_field = 1'b0;
        end else if (!in_field) begin
          in_field = 1'b1;
          fields = fields + 1;
        end
      end
    end
  endfunction

  task fail(input [8*160:1] what);
    begin
      $display("FAIL: line %0d of the register script: %0s at cycle %0d", line_number, what, cycle);
      $fatal(1, "FAIL");
    end
  endtask

  task play;
    reg done;
    begin
      script = $fopen("gate_regs.txt", "r");
      if (script == 0) $fatal(1, "FAIL: no gate_regs.txt");
      line_number = 0;
      done = 1'b0;
      while (!done) begin
        if ($fgets(text, script) == 0) fail("no end line");
        line_number = line_number + 1;
        op = "";
        count = fields(text);
        if ($sscanf(text, "%s %h %h %h %h", op, field_a, field_b, field_c, field_d) == 0) fail("line not understood");
        if (op == "write" && count == 3) begin
          lite_write(field_a[16:0], field_b, resp);
          if (resp !== 2'b00) fail("write answered with an error");
          if (field_a[11:0] == 12'h010) doorbell_cycle = cycle;
        end else if (op == "read" && count == 4) begin
          lite_read(field_a[16:0], value, resp);
          if (resp !== 2'b00 || (value & field_c) !== (field_b & field_c)) begin
            $display("read of %h gave %h with response %b, expected %h under mask %h", field_a, value, resp, field_b,
                     field_c);
            fail("read mismatch");
          end
        end else if (op == "poll" && count == 5) begin
          start = cycle;
          lite_read(field_a[16:0], value, resp);
          while ((value & field_c) !== (field_b & field_c)) begin
            if (cycle - start > field_d) fail("poll timed out");
            lite_read(field_a[16:0], value, resp);
          end
        end else if (op == "irqwait" && count == 3) begin
          start = cycle;
          while ((irq_s & field_a[15:0]) !== field_a[15:0]) begin
            if (cycle - start > field_b) fail("no interrupt");
            @(posedge clk);
          end
          irq_cycle = cycle;
        end else if (op == "irq" && count == 2) begin
          repeat (4) @(posedge clk);
          if (irq_s !== field_a[15:0]) begin
            $display("irq is %b, expected %b", irq_s, field_a[15:0]);
            fail("interrupt mismatch");
          end
        end else if (op == "end") begin
          done = 1'b1;
        end else begin
          fail("line not understood");
        end
      end
      $fclose(script);
    end
  endtask

  // Expected image and the regions named in a mismatch report
  reg [511:0] expected[0:LINES-1];
  reg [31:0] region_first[0:15];
  reg [31:0] region_last[0:15];
  reg [8*24:1] region_name[0:15];
  integer regions, region, line, lane, mismatches;
  reg [8*24:1] where;

  task compare;
    integer file;
    begin
      for (line = 0; line < LINES; line = line + 1) expected[line] = 512'd0;
      $readmemh("gate_exp.hex", expected);
      file = $fopen("gate_regions.txt", "r");
      if (file == 0) $fatal(1, "FAIL: no gate_regions.txt");
      regions = 0;
      while (regions < 16 && $fscanf(file, "%h %h %s", region_first[regions], region_last[regions],
                                     region_name[regions]) == 3) begin
        regions = regions + 1;
      end
      $fclose(file);
      mismatches = 0;
      for (line = 0; line < LINES; line = line + 1) begin
        if (mem.lines[line] !== expected[line]) begin
          mismatches = mismatches + 1;
          if (mismatches <= 10) begin
            where = "other";
            for (region = 0; region < regions; region = region + 1) begin
              if (line >= region_first[region] && line <= region_last[region]) where = region_name[region];
            end
            for (lane = 0; lane < 64; lane = lane + 1) begin
              if (mem.lines[line][8*lane+:8] !== expected[line][8*lane+:8]) begin
                $display("ERROR: %0s byte at %h is %h, expected %h", where, mem.image_base + 64 * line + lane,
                         mem.lines[line][8*lane+:8], expected[line][8*lane+:8]);
              end
            end
          end
        end
      end
      if (mismatches != 0) $display("ERROR: %0d lines of memory differ from the integer model", mismatches);
      errors = errors + mismatches + mem.errors;
    end
  endtask

  // Run
  initial begin
    if ($value$plusargs("watchdog=%d", watchdog)) $display("watchdog at cycle %0d", watchdog);
    // The first access goes out in the first cycle after the release edge
    @(posedge clk);
    while (cycle != RESET_CYCLES) @(posedge clk);
    play;
    compare;
    if (mem.errors != 0) $display("ERROR: %0d bursts outside the memory image", mem.errors);
    $display("doorbell to interrupt: %0d cycles, run: %0d cycles", irq_cycle - doorbell_cycle, cycle);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS gate");
    $finish;
  end

endmodule
