// Reference step from doorbell to interrupt against the two-engine target, bit-exact
if (1) begin : ref_step_latency
  localparam longint TARGET = 64_000;
  localparam longint REFERENCE_CHARGE = 36_864;

  task automatic test_ref_step_latency();
    longint doorbell;
    longint cycles;
    port_totals_t opening;
    job_t job;
    layer_t layer;
    step_reads_t reads;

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
    job = model.read_job(list.jobs[0].desc);
    layer = model.read_layer(job.model_ptr + 64);
    reads = rate_reads(layer);
    check(list.jobs.size() == 1 && rate_layer_count(job) == 1 && job.frames == 1,
          "case is not one job of one layer and one frame");

    opening = port_totals;
    for (int id = 0; id < RATE_READ_IDS; id++) port_reads_peak[id] = port_reads_open[id];
    post_batch(0);
    doorbell = lite.last_write_cycle;
    collect(16'h0001, 1, 1_000_000);
    cycles = irq_mon.last_rise[0] - doorbell;
    $display("ref_step_latency: %0d cycles from doorbell to interrupt, target %0d", cycles, TARGET);
    $display("ref_step_latency: charge %0d array cycles, read beats %0d", rate_charge(layer),
             reads.weights + reads.biases + reads.operands + reads.records);
    $display("ref_step_latency: weights %0d, biases %0d, x and h %0d, cell records %0d", reads.weights, reads.biases,
             reads.operands, reads.records);
    show_read_port("ref_step_latency: read port from doorbell to interrupt", opening, port_totals, cycles, 1);

    run_reference(0);
    check(model.charge == REFERENCE_CHARGE && rate_charge(layer) == REFERENCE_CHARGE,
          $sformatf("case charges %0d array cycles by the model and %0d by the rule, not one reference step",
                    model.charge, rate_charge(layer)));
    check_results();
    check(irq_mon.last_rise[0] > doorbell, "no interrupt after the doorbell");
    check(cycles <= TARGET, $sformatf("doorbell to interrupt %0d cycles, target %0d", cycles, TARGET));
    finish("ref_step_latency");
  endtask
end
