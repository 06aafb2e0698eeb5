// Reference projected-LSTM step at full size, bit-exact and timed from doorbell to interrupt
if (1) begin : ref_step
  localparam longint LIMIT = 80_000;

  task automatic test_ref_step();
    longint doorbell;
    longint cycles;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("ref_step");
    mem.latency_min = 256;
    mem.latency_max = 256;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    setup_all_tenants();
    irq_mon.allowed = 16'h0001;

    post_batch(0);
    doorbell = lite.last_write_cycle;
    collect(16'h0001, 1, 1_000_000);
    cycles = irq_mon.last_rise[0] - doorbell;
    $display("ref_step cycles %0d", cycles);
    check(cycles <= LIMIT, $sformatf("doorbell to interrupt %0d cycles, limit %0d", cycles, LIMIT));

    run_reference(0);
    check(model.charge == 73_728, $sformatf("case charges %0d array cycles, not one reference step", model.charge));
    check_results();
    finish("ref_step");
  endtask
end
