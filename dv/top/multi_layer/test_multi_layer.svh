// Four mixed layers over eight frames, then a second job on the group with a reset and an idle stream
if (1) begin : multi_layer
  task automatic test_multi_layer();
    watchdog_limit = 4_000_000;
    settings_from_plusargs();
    load_case("multi_layer");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    run_case(1_500_000);
    finish("multi_layer");
  endtask
end
