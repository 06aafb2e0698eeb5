// INT4 projected LSTM with INT4 FC layers (ReLU and sigmoid)
if (1) begin : int4
  task automatic test_int4();
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("int4");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    run_case(1_500_000);
    finish("int4");
  endtask
end
