// SystemVerilog reference model against the Python integer model
module tb_ref_model;
  import bnp_tb_pkg::*;
  import bnp_ref_pkg::*;
  import bnp_arith_pkg::*;

  bit clk = 0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 1_000_000) $fatal(1, "watchdog expired");
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Rounding rule, worked by hand from the definition
  task automatic check_rounding();
    check(rq(3, 1, 1) == 2, "rq 1.5 rounds to 2");
    check(rq(5, 1, 1) == 2, "rq 2.5 rounds to 2");
    check(rq(-3, 1, 1) == -2, "rq -1.5 rounds to -2");
    check(rq(-5, 1, 1) == -2, "rq -2.5 rounds to -2");
    check(rq(7, 1, 2) == 2, "rq 1.75 rounds to 2");
    check(rq(-7, 1, 2) == -2, "rq -1.75 rounds to -2");
    check(rq(9, 1, 3) == 1, "rq 1.125 rounds to 1");
    check(rq(12345, 3, 0) == 37035, "rq with shift 0 is the product");
  endtask

  task automatic check_tables();
    int handle = $fopen("activation_table.txt", "r");
    int index;
    longint sig;
    longint th;
    int count = 0;
    if (handle == 0) begin
      errors++;
      $error("activation_table.txt missing");
      return;
    end
    while ($fscanf(handle, "%d %d %d", index, sig, th) == 3) begin
      check(activation_point(1'b0, index) == sig, $sformatf("sigmoid point %0d: %0d against %0d",
                                                            index, activation_point(1'b0, index), sig));
      check(activation_point(1'b1, index) == th, $sformatf("tanh point %0d: %0d against %0d", index,
                                                           activation_point(1'b1, index), th));
      count++;
    end
    $fclose(handle);
    check(count == 129, $sformatf("activation table has %0d points", count));

    // Exact function within 2^-10 over the whole input range
    for (int value = -32767; value <= 32767; value++) begin
      real x = real'(value) / 4096.0;
      real sig_exact = 1.0 / (1.0 + $exp(-x));
      real th_exact = (1.0 - $exp(-2.0 * x)) / (1.0 + $exp(-2.0 * x));
      real sig_error = real'(sigmoid(value)) / 16384.0 - sig_exact;
      real th_error = real'(tanh(value)) / 16384.0 - th_exact;
      if (sig_error < 0) sig_error = -sig_error;
      if (th_error < 0) th_error = -th_error;
      check(sig_error <= 1.0 / 1024.0, $sformatf("sigmoid error at %0d", value));
      check(th_error <= 1.0 / 1024.0, $sformatf("tanh error at %0d", value));
    end
  endtask

  task automatic run_case(string name);
    bnp_mem_image image = new;
    bnp_mem_image expected = new;
    bnp_job_list list = new;
    bnp_ref_model model;
    range_t none[$];
    int status_count[6];
    int mismatches;

    if (image.load({name, ".mem"}) <= 0 || expected.load({name, ".exp"}) <= 0 || list.load({name, ".jobs"}) <= 0) begin
      errors++;
      $error("case %s could not be read", name);
      return;
    end
    check(list.expects.size() == list.jobs.size(), $sformatf("%s: %0d results for %0d jobs", name,
                                                              list.expects.size(), list.jobs.size()));
    model = new(list.lanes, list.streams, image);
    foreach (status_count[index]) status_count[index] = 0;
    foreach (list.jobs[index]) begin
      cpl_t got = model.run_job(list.jobs[index].desc);
      cpl_t want = list.expects[index];
      status_count[got.status]++;
      check(got == want, $sformatf("%s job %0h: record %0d/%0h/%0d/%0d, integer model %0d/%0h/%0d/%0d", name,
                                   got.job_id, got.status, got.field, got.layer, got.frame, want.status,
                                   want.field, want.layer, want.frame));
      #2;
    end
    mismatches = compare_images(image, expected, none);
    check(mismatches == 0, $sformatf("%s: %0d bytes differ from the integer model", name, mismatches));

    // A cross-check is only worth something if both paths were taken
    check(status_count[ST_OK] >= list.jobs.size() / 2, $sformatf("%s: only %0d jobs ran", name, status_count[ST_OK]));
    check(status_count[ST_DESC] > 0, $sformatf("%s: no invalid descriptor", name));
    check(status_count[ST_FORMAT] > 0, $sformatf("%s: no weight format fault", name));
    $display("%s: %0d jobs, %0d ok, %0d invalid, %0d format faults, %0d lines compared", name,
             list.jobs.size(), status_count[ST_OK], status_count[ST_DESC], status_count[ST_FORMAT],
             expected.lines.size());
  endtask

  initial begin
    check_rounding();
    check_tables();
    run_case("refcheck_pnr");
    run_case("refcheck_full");
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS ref_model");
    $finish;
  end
endmodule
