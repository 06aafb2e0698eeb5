// Dense projected LSTM with a gate matrix of 4,096 rows by 1,024 columns, one frame of 64 streams
if (1) begin : largest_matrix
  task automatic test_largest_matrix();
    longint doorbell;
    watchdog_limit = 20_000_000;
    settings_from_plusargs();
    load_case("largest");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    setup_all_tenants();
    irq_mon.allowed = 16'h0001;

    post_batch(0);
    doorbell = lite.last_write_cycle;
    collect(16'h0001, 1, 10_000_000);
    run_reference(0);
    $display("largest_matrix: doorbell to interrupt %0d cycles, %0d array cycles charged",
             irq_mon.last_rise[0] - doorbell, model.charge);
    check_results();
    finish("largest_matrix");
  endtask
end
