// Two GRU layers, INT8 then INT4, with part of the batch reset
if (1) begin : gru
  task automatic test_gru();
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("gru");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    run_case(1_500_000);
    finish("gru");
  endtask
end
