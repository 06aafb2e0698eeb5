// Block reset in mid-traffic with the memory kept, then a new job
if (1) begin : block_reset
  localparam int HOLD = 12;

  task automatic test_block_reset();
    logic [31:0] value;
    logic [1:0] resp;
    longint waited = 0;
    int first = 0;
    int second = 1;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("block_reset");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    irq_mon.allowed = 16'h0003;

    // Traffic of the first tenant
    setup_tenant(list.tenants[first]);
    post_batch(0);
    while (!(mem.reads_outstanding > 0 && mem.writes_outstanding > 0)) begin
      @(negedge clk);
      if (++waited > 1_000_000) $fatal(1, "never saw reads and writes outstanding together");
    end
    $display("reset with %0d reads and %0d writes outstanding at cycle %0d", mem.reads_outstanding,
             mem.writes_outstanding, cycle);

    // Block reset alone, with the memory keeping its responses
    rst_n = 0;
    repeat (HOLD) @(negedge clk);
    rst_n = 1;
    lite.read(17'(regs("ID")), value, resp, 1);
    check(resp == 0 && value == regs("ID_VALUE"), $sformatf("first access after reset: %h, response %0d", value, resp));
    check(reset_bursts_started == 0, $sformatf("%0d bursts started in reset", reset_bursts_started));
    lite.reg_read(regs("STATUS"), value);
    check((value & regs("STATUS_QUIET")) != 0 && (value & regs("STATUS_IDLE")) == 0,
          $sformatf("STATUS after reset reads %h", value));
    tail[list.tenants[first].tenant] = 0;
    consumed[list.tenants[first].tenant] = 0;

    // New job, posted during the quiet period
    setup_tenant(list.tenants[second]);
    post_batch(1);
    collect(16'h1 << list.tenants[second].tenant, 1, 1_500_000);
    waited = 0;
    do begin
      lite.reg_read(regs("STATUS"), value);
      if (++waited > 10_000) $fatal(1, "STATUS never idle, reads %h", value);
    end while ((value & regs("STATUS_IDLE")) == 0);
    check((value & regs("STATUS_QUIET")) == 0, "quiet period still running when idle");

    // The cut jobs leave their regions undefined
    foreach (list.jobs[index]) begin
      if (list.jobs[index].batch == 0) begin
        void'(model.run_job(list.jobs[index].desc));
        foreach (model.written[span]) skip_ranges.push_back(model.written[span]);
      end
    end
    run_reference(1);
    check_results();
    finish("block_reset");
  endtask
end
