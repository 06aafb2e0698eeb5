// Back-to-back reference steps, their cycles over the charge and the state write burst lengths
if (1) begin : bandwidth
  localparam longint LIMIT = 80_000;
  localparam int STATE_WRITE_ID = 5;
  localparam int WEIGHT_ID = 1;

  task automatic test_bandwidth();
    longint start;
    longint total;
    longint short_bursts = 0;
    longint charge;
    int steps;
    logic [15:0] mask;
    job_t job;
    watchdog_limit = 6_000_000;
    settings_from_plusargs();
    load_case("bandwidth");
    mem.latency_min = 256;
    mem.latency_max = 256;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    setup_all_tenants();
    irq_mon.allowed = 16'h0001;
    job = model.read_job(list.jobs[0].desc);
    charge = rate_charge(model.read_layer(job.model_ptr + 64));

    steps = batch_jobs(0, mask);
    post_batch(0);
    start = lite.last_write_cycle;
    collect(mask, steps, 3_000_000);
    total = cycle - start;
    $display("bandwidth cycles per step %0d, %0d above the charge of %0d", total / steps, total / steps - charge,
             charge);

    // The limit is the one of a single step from doorbell to interrupt, because the figure for steps
    // back to back is given without back-pressure
    check(total <= LIMIT * steps, $sformatf("%0d cycles for %0d steps, limit %0d per step", total, steps, LIMIT));

    for (int len = 0; len < 15; len++) short_bursts += mem.write_lengths[STATE_WRITE_ID][len];
    check(mem.write_lengths[STATE_WRITE_ID][15] > 0, "no 16-beat state write");
    check(short_bursts == 0, $sformatf("%0d state and output writes shorter than 16 beats", short_bursts));
    $display("weight reads: %0d of 16 beats, %0d shorter", mem.read_lengths[WEIGHT_ID][15],
             mem.read_bursts - mem.read_lengths[WEIGHT_ID][15]);

    run_reference(0);
    check_results();
    finish("bandwidth");
  endtask
end
