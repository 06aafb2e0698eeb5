// Random jobs on two tenants at the pnr size
if (1) begin : random_jobs
  task automatic test_random_jobs();
    watchdog_limit = 20_000_000;
    settings_from_plusargs();
    load_case("random_jobs");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    run_case(15_000_000);
    finish("random_jobs");
  endtask
end
