// One-port RAM wrapper against a plain array model, at two shapes
module tb_ram_1p;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  bit done_wide = 1'b0;
  bit done_narrow = 1'b0;

  bnp_ram_1p_check #(
      .WIDTH(512),
      .DEPTH(64),
      .SEED (11)
  ) u_wide (
      .clk   (clk),
      .cycles(CYCLES),
      .errors(),
      .done  ()
  );

  bnp_ram_1p_check #(
      .WIDTH(40),
      .DEPTH(256),
      .SEED (29)
  ) u_narrow (
      .clk   (clk),
      .cycles(CYCLES),
      .errors(),
      .done  ()
  );

  initial begin
    wait (u_wide.done && u_narrow.done);
    if (u_wide.errors != 0 || u_narrow.errors != 0) begin
      $fatal(1, "ram_1p: %0d and %0d mismatches", u_wide.errors, u_narrow.errors);
    end
    $display("PASS ram_1p (%0d reads checked)", u_wide.reads + u_narrow.reads);
    $finish;
  end

  initial begin
    repeat (4 * CYCLES) @(posedge clk);
    $fatal(1, "ram_1p: watchdog");
  end
endmodule

module bnp_ram_1p_check #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 64,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  int   cycles,
    output int   errors,
    output bit   done
);
  localparam int AW = $clog2(DEPTH);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  int reads = 0;

  bnp_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  initial begin
    logic check_pending;
    logic [WIDTH-1:0] expected;
    int seed_value;
    seed_value = $urandom(SEED);
    errors = 0;
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    check_pending = 1'b0;
    expected = '0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      // The read issued last cycle is visible now, and held while the RAM idles
      if (check_pending && rdata !== expected) begin
        errors++;
        $error("ram %0dx%0d: read mismatch at cycle %0d", DEPTH, WIDTH, cycle);
      end
      check_pending = 1'b0;
      en = ($urandom_range(0, 3) != 0);
      addr = AW'($urandom_range(0, DEPTH - 1));
      we = (!written[addr]) || ($urandom_range(0, 1) == 0);
      wdata = random_word();
      if (en && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expected = model[addr];
        check_pending = 1'b1;
        reads++;
      end
    end
    done = 1'b1;
  end
endmodule
