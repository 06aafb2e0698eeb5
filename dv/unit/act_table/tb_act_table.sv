// Every Q12 input through bnp_act_fn for both functions, with the results written
// to act_table.txt for the check script.
module tb_act_table;
  import bnp_pkg::*;
  import bnp_arith_pkg::*;

  localparam int LATENCY = 5;
  localparam int INPUTS = 1 << ACT_IN_W;
  localparam int TOTAL = 2 * INPUTS;
  localparam int WATCHDOG = TOTAL + 1000;
  localparam real LIMIT = 1.0 / 1024.0;

  logic clk = 1'b0;
  logic enable;
  logic tanh_sel;
  logic signed [ACT_IN_W-1:0] a;
  logic signed [ACT_OUT_W-1:0] y;

  always #5 clk = !clk;

  bnp_act_fn u_dut (
      .clk(clk),
      .enable(enable),
      .tanh_sel(tanh_sel),
      .a(a),
      .y(y)
  );

  // Inputs issued so far, kept so each output can be matched with its input
  int sent_raw[$];
  bit sent_tanh[$];
  bit valid_pipe[LATENCY];
  int received = 0;
  int errors = 0;
  int cycles = 0;
  real worst[2] = '{0.0, 0.0};
  int file;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d of %0d results after %0d cycles", received, TOTAL, cycles);
      $fatal(1, "FAIL act_table");
    end
  end

  initial begin
    file = $fopen("act_table.txt", "w");
    if (file == 0) $fatal(1, "cannot open act_table.txt");
    enable = 1'b1;
    tanh_sel = 1'b0;
    a = '0;
    for (int slot = 0; slot < LATENCY; slot++) valid_pipe[slot] = 1'b0;

    for (int index = 0; index < TOTAL + LATENCY; index++) begin
      automatic bit feed = index < TOTAL;
      automatic int raw = (index % INPUTS) - INPUTS / 2;
      if (feed) begin
        tanh_sel = index >= INPUTS;
        a = ACT_IN_W'(sat_act(raw));
        sent_raw.push_back(raw);
        sent_tanh.push_back(tanh_sel);
      end
      @(posedge clk);
      #1;
      for (int slot = LATENCY - 1; slot > 0; slot--) valid_pipe[slot] = valid_pipe[slot-1];
      valid_pipe[0] = feed;
      if (valid_pipe[LATENCY-1]) begin
        automatic int raw_out = sent_raw.pop_front();
        automatic bit tanh_out = sent_tanh.pop_front();
        automatic real x = real'(sat_act(raw_out)) / 4096.0;
        automatic real error = real'(y) / 16384.0 - exact_activation(tanh_out, x);
        if (error < 0.0) error = -error;
        if (error > worst[tanh_out]) worst[tanh_out] = error;
        if (error > LIMIT) begin
          errors++;
          if (errors < 10) $error("%s(%0d) = %0d, error %g", tanh_out ? "tanh" : "sigmoid",
                                  sat_act(raw_out), y, error);
        end
        $fdisplay(file, "%0d %0d %0d", tanh_out, raw_out, y);
        received++;
      end
    end
    $fclose(file);

    $display("worst error: sigmoid %g, tanh %g (limit %g)", worst[0], worst[1], LIMIT);
    if (received != TOTAL) begin
      $error("%0d results for %0d inputs", received, TOTAL);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL act_table: %0d errors", errors);
    $display("PASS act_table");
    $finish;
  end

endmodule
