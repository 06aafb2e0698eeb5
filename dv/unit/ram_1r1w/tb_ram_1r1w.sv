// Two-port RAM wrapper against a plain array model, with same-address collisions
module tb_ram_1r1w;
  localparam int WIDTH = 46;
  localparam int DEPTH = 32;
  localparam int AW = $clog2(DEPTH);
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic we;
  logic re;
  logic [AW-1:0] waddr;
  logic [AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  int errors = 0;
  int reads = 0;
  int collisions = 0;

  bnp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  initial begin
    logic check_pending;
    logic [WIDTH-1:0] expected;
    int seed_value;
    seed_value = $urandom(7);
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    check_pending = 1'b0;
    expected = '0;

    // Fill every word so that reads are defined
    for (int i = 0; i < DEPTH; i++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = AW'(i);
      wdata = {$urandom, $urandom};
      model[i] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (check_pending && rdata !== expected) begin
        errors++;
        $error("1r1w: read mismatch at cycle %0d", cycle);
      end
      check_pending = 1'b0;
      we = ($urandom_range(0, 1) == 0);
      re = ($urandom_range(0, 3) != 0);
      waddr = AW'($urandom_range(0, DEPTH - 1));
      raddr = ($urandom_range(0, 3) == 0) ? waddr : AW'($urandom_range(0, DEPTH - 1));
      wdata = {$urandom, $urandom};
      // A read of the word written in the same cycle returns the old contents
      if (re) begin
        expected = model[raddr];
        check_pending = 1'b1;
        reads++;
        if (we && waddr == raddr) collisions++;
      end
      if (we) model[waddr] = wdata;
    end
    @(negedge clk);
    if (errors != 0 || collisions == 0) begin
      $fatal(1, "1r1w: %0d mismatches, %0d collisions", errors, collisions);
    end
    $display("PASS ram_1r1w (%0d reads, %0d same-address collisions)", reads, collisions);
    $finish;
  end

  initial begin
    repeat (4 * CYCLES) @(posedge clk);
    $fatal(1, "ram_1r1w: watchdog");
  end
endmodule
