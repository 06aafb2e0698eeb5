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

  // Charges worked by hand from the two-engine rule, and the reset value of QUANTUM
  function automatic layer_t shape(int kind, int width_in, int cells, int proj, int k_x, int k_h, int k_p);
    layer_t layer;
    layer.kind = kind;
    layer.width_in = width_in;
    layer.cells = cells;
    layer.proj = proj;
    layer.k_x = k_x;
    layer.k_h = k_h;
    layer.k_p = k_p;
    return layer;
  endfunction

  task automatic check_charges();
    bnp_mem_image image = new;
    bnp_ref_model full = new(16, 64, image);
    bnp_ref_model pnr = new(4, 8, image);
    check(full.step_charge(shape(PLSTM, 512, 1024, 512, 128, 128, 256)) == 36_864, "reference step charge");
    check(QUANTUM_RESET == 36_864, "QUANTUM reset value");
    check(full.step_charge(shape(LSTM, 16, 3, 0, 16, 0, 0)) == 2 * 4 * 4, "full LSTM of 3 cells, one group");
    check(full.step_charge(shape(GRU, 32, 33, 0, 32, 16, 0)) == 17 * 3 * 4, "full GRU of 33 cells, three groups");
    check(full.step_charge(shape(FC, 64, 1, 0, 64, 0, 0)) == 1 * 4, "full FC of one row");
    check(full.step_charge(shape(FC, 128, 3, 0, 128, 0, 0)) == 2 * 8, "full FC of 3 rows, eight groups");
    check(pnr.step_charge(shape(LSTM, 8, 5, 0, 8, 4, 0)) == 3 * 4 * 3, "pnr LSTM of 5 cells");
    check(pnr.step_charge(shape(LSTM, 8, 1, 0, 8, 0, 0)) == 1 * 4 * 2, "pnr LSTM of one cell");
    check(pnr.step_charge(shape(GRU, 12, 6, 0, 12, 0, 0)) == 3 * 3 * 3, "pnr GRU of 6 cells, three groups");
    check(pnr.step_charge(shape(PLSTM, 8, 4, 1, 8, 0, 4)) == 2 * 4 * 2 + 1, "pnr projection of one row");
    check(pnr.step_charge(shape(PLSTM, 8, 7, 3, 4, 0, 4)) == 4 * 4 + 2, "pnr projection of 3 rows over 7 cells");
    check(pnr.step_charge(shape(FC, 4, 1, 0, 4, 0, 0)) == 1, "pnr FC of one row, one group");
  endtask

  task automatic run_case(string name);
    bnp_mem_image image = new;
    bnp_mem_image expected = new;
    bnp_job_list list = new;
    bnp_ref_model model;
    range_t none[$];
    int status_count[6];
    int mismatches;
    int charged = 0;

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
      if (got.status == ST_OK) begin
        charged++;
        check(list.charges.exists(got.job_id) && model.charge == list.charges[got.job_id],
              $sformatf("%s job %0h: charge %0d, integer model %0d", name, got.job_id, model.charge,
                        list.charges.exists(got.job_id) ? list.charges[got.job_id] : -1));
      end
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
    check(list.charges.size() == charged, $sformatf("%s: %0d charges for %0d jobs that ran", name, list.charges.size(),
                                                    charged));
    $display("%s: %0d jobs, %0d ok, %0d invalid, %0d format faults, %0d lines compared, %0d charges", name,
             list.jobs.size(), status_count[ST_OK], status_count[ST_DESC], status_count[ST_FORMAT],
             expected.lines.size(), charged);
  endtask

  initial begin
    check_rounding();
    check_tables();
    check_charges();
    run_case("refcheck_pnr");
    run_case("refcheck_full");
    run_case("refcheck_odd_pnr");
    run_case("refcheck_odd_full");
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS ref_model");
    $finish;
  end
endmodule
