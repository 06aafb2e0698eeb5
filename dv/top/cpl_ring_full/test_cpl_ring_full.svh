// Completion ring left full by its reader while another tenant runs, pnr build
if (1) begin : cpl_ring_full
  localparam int STALLED = 4;
  localparam int RUNNER = 9;
  localparam int RING = 4;
  localparam int STALLED_JOBS = 10;
  localparam int RUNNER_JOBS = 6;

  function automatic int completions_of(int tenant);
    int count = 0;
    foreach (completion_aws[index]) if (completion_aws[index].tenant == tenant) count++;
    return count;
  endfunction

  task automatic test_cpl_ring_full();
    logic [31:0] value;
    logic [15:0] both;
    int info;
    longint start;
    longint runner_time;
    line_t ring_line;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("cpl_ring_full");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    foreach (list.tenants[index]) setup_tenant(list.tenants[index], 4);
    both = (16'h1 << STALLED) | (16'h1 << RUNNER);
    irq_mon.allowed = both;
    info = list.find_tenant(STALLED);
    check(list.tenants[info].cring_size == RING, "case has the wrong completion ring size");
    foreach (list.jobs[index]) expect_plain(index);

    // The stalled tenant posts everything and reads nothing
    start = cycle;
    ring_doorbell(RUNNER, RUNNER_JOBS);
    ring_doorbell(STALLED, STALLED_JOBS);
    poll_register(tenant_reg(STALLED, "CRING_PROD"), 32'hFFFF, RING - 1, 300_000, "stalled producer");

    // The runner finishes on its own while the stalled tenant holds
    while (got_records.size() < RUNNER_JOBS) collect_tenant(RUNNER, 1, 400_000);
    runner_time = cycle - start;
    $display("runner finished %0d jobs in %0d cycles beside the full ring", RUNNER_JOBS, runner_time);
    check(runner_time < 400_000, $sformatf("runner took %0d cycles", runner_time));
    wait_cycles(20_000);
    expect_tenant(STALLED, "DRING_HEAD", RING - 1);
    expect_tenant(STALLED, "CRING_PROD", RING - 1);
    expect_tenant(STALLED, "CRING_CONS", 0);
    check(completions_of(STALLED) == RING - 1, $sformatf("%0d completion writes on a ring with room for %0d",
                                                         completions_of(STALLED), RING - 1));
    ring_line = mem.image.get_line(list.tenants[info].cring >> 6);
    check(ring_line[511:384] == 0, "the reserved entry of the full ring was written");
    read_tenant(STALLED, "ERR_STATUS", value);
    check(value == 0, $sformatf("stalled ERR_STATUS reads %h", value));

    // Reading resumes the tenant until every job is done
    start = cycle;
    while (got_records.size() < RUNNER_JOBS + STALLED_JOBS) begin
      if (cycle - start > 1_000_000) $fatal(1, "stalled tenant did not finish, %0d records", got_records.size());
      collect_tenant(STALLED, 1, 300_000);
    end
    check(completions_of(STALLED) == STALLED_JOBS, $sformatf("%0d completion writes for %0d jobs",
                                                             completions_of(STALLED), STALLED_JOBS));
    check_outcome(both);
    finish("cpl_ring_full");
  endtask
end
