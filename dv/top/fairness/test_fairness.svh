// Array shares of weighted backlogged tenants, a newcomer's wait and rejoining tenants, pnr build.
// Every step charges 96 rows on each engine x 22 groups = 2,112 array cycles.
if (1) begin : fairness
  localparam longint STEP = 2112;
  localparam longint WARMUP = 100_000;
  localparam longint MEASURE = 1_000_000;
  localparam longint WINDOW = 200_000;
  localparam real TOLERANCE = 0.03;
  localparam int NEWCOMER = 4;
  localparam int BACKLOGGED = 8;
  localparam longint REJOIN_WARMUP = 50_000;
  localparam longint REJOIN_MEASURE = 400_000;

  typedef struct {
    longint cycle;
    longint count[16];
  } sample_t;

  sample_t samples[$];
  int weights[4] = '{8, 4, 2, 2};

  task automatic take_sample(logic [15:0] mask);
    sample_t entry;
    logic [31:0] value;
    foreach (entry.count[tenant]) begin
      entry.count[tenant] = 0;
      if (!mask[tenant]) continue;
      lite.reg_read(tenant_reg(tenant, "ARRAY_CYCLES_LO"), value);
      entry.count[tenant] = longint'(value);
    end
    entry.cycle = cycle;
    samples.push_back(entry);
  endtask

  // Shares over every window of the samples from first on
  task automatic check_windows(int first, output real worst);
    int stop = first;
    worst = 0;
    for (int start = first; start < samples.size(); start++) begin
      longint total = 0;
      while (stop < samples.size() && samples[stop].cycle - samples[start].cycle < WINDOW) stop++;
      if (stop == samples.size()) break;
      for (int tenant = 0; tenant < 4; tenant++) total += samples[stop].count[tenant] - samples[start].count[tenant];
      check(total > WINDOW / 2, $sformatf("only %0d array cycles charged in the window from %0d", total,
                                          samples[start].cycle));
      for (int tenant = 0; tenant < 4; tenant++) begin
        real share = real'(samples[stop].count[tenant] - samples[start].count[tenant]) / real'(total);
        real error = share - real'(weights[tenant]) / 16.0;
        if (error < 0) error = -error;
        if (error > worst) worst = error;
        if (error > TOLERANCE) begin
          check(0, $sformatf("tenant %0d share %0.4f against %0.4f in the window from cycle %0d", tenant, share,
                             real'(weights[tenant]) / 16.0, samples[start].cycle));
          return;
        end
      end
    end
  endtask

  // Rejoining tenants post their next one-step job as soon as the last one is read
  task automatic serve_rejoiners(ref int rejoined[16]);
    logic [31:0] producer;
    for (int tenant = 5; tenant <= 7; tenant++) begin
      int info;
      addr_t record;
      if (irq[tenant] !== 1'b1) continue;
      info = list.find_tenant(tenant);
      lite.reg_write(tenant_reg(tenant, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
      lite.reg_read(tenant_reg(tenant, "CRING_PROD"), producer);
      while (consumed[tenant] != int'(producer)) begin
        record = list.tenants[info].cring + addr_t'(16 * consumed[tenant]);
        check(mem.image.read_le(record + 4, 1) == 0, $sformatf("rejoining tenant %0d job ended with status %0d",
                                                              tenant, mem.image.read_le(record + 4, 1)));
        consumed[tenant] = (consumed[tenant] + 1) % list.tenants[info].cring_size;
        rejoined[tenant]++;
        ring_doorbell(tenant, (tail[tenant] + 1) % list.tenants[info].dring_size);
      end
      lite.reg_write(tenant_reg(tenant, "CRING_CONS"), 32'(consumed[tenant]));
    end
  endtask

  task automatic test_fairness();
    logic [31:0] value;
    logic [15:0] mask;
    longint start;
    longint candidate;
    longint others;
    real worst;
    real share;
    int first;
    int arrival;
    int rejoined[16];
    longint total;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("fairness");
    mem.latency_min = 20;
    mem.latency_max = 100;
    mem.backpressure_pct = 10;
    reset_block();
    check_identity();

    // Four backlogged tenants weighted 8:4:2:2
    for (int tenant = 0; tenant < 5; tenant++) begin
      setup_tenant(list.tenants[list.find_tenant(tenant)], tenant < 4 ? weights[tenant] : 2);
    end
    irq_mon.allowed = 16'h001F;
    for (int tenant = 0; tenant < 4; tenant++) ring_doorbell(tenant, 7);
    mask = 16'h000F;
    start = cycle;
    while (cycle - start < WARMUP + MEASURE) take_sample(mask);
    first = 0;
    while (samples[first].cycle - start < WARMUP) first++;
    check_windows(first, worst);
    $display("fairness: %0d samples, worst share error %0.4f over %0d-cycle windows", samples.size() - first, worst,
             WINDOW);
    for (int tenant = 0; tenant < 4; tenant++) begin
      check(samples[$].count[tenant] < 7 * 64 * STEP, $sformatf("tenant %0d ran out of work", tenant));
    end
    lite.reg_read(regs("STATUS"), value);
    check((value & regs("STATUS_WAIT_OVERRUN")) == 0, "WAIT_OVERRUN set with four backlogged tenants");

    // A newcomer waits at most one step of each other tenant with work
    samples.delete();
    mask = 16'h001F;
    take_sample(mask);
    ring_doorbell(NEWCOMER, 1);
    start = cycle;
    do begin
      take_sample(mask);
      if (cycle - start > 200_000) $fatal(1, "newcomer never dispatched");
    end while (samples[$].count[NEWCOMER] == 0);
    candidate = last_desc_beat[NEWCOMER];
    arrival = 0;
    while (arrival < samples.size() && samples[arrival].cycle - 120 < candidate) arrival++;
    others = 0;
    if (arrival < samples.size()) begin
      for (int tenant = 0; tenant < 4; tenant++) others += samples[$].count[tenant] - samples[arrival].count[tenant];
    end
    $display("newcomer: descriptors in at %0d, dispatched by %0d, %0d steps of others between", candidate,
             samples[$].cycle, others / STEP);
    check(candidate > start, "no descriptor read of the newcomer seen");
    check(others / STEP <= 4, $sformatf("newcomer waited %0d steps of the four others", others / STEP));

    // Three rejoining tenants and one backlogged, equal weights, after a block reset
    reset_block();
    samples.delete();
    foreach (rejoined[tenant]) rejoined[tenant] = 0;
    for (int tenant = 5; tenant <= BACKLOGGED; tenant++) begin
      automatic int info = list.find_tenant(tenant);
      if (tenant != BACKLOGGED) begin
        list.tenants[info].dring_size = 4;
        place_descriptor(job_index(tenant, 0), tenant, 3);
      end
      setup_tenant(list.tenants[info], 4);
    end
    irq_mon.allowed = 16'h01E0;
    ring_doorbell(BACKLOGGED, 5);
    for (int tenant = 5; tenant <= 7; tenant++) ring_doorbell(tenant, 1);
    mask = 16'h01E0;
    start = cycle;
    while (cycle - start < REJOIN_WARMUP + REJOIN_MEASURE) begin
      serve_rejoiners(rejoined);
      take_sample(mask);
    end
    first = 0;
    while (samples[first].cycle - start < REJOIN_WARMUP) first++;
    total = 0;
    for (int tenant = 5; tenant <= BACKLOGGED; tenant++) total += samples[$].count[tenant] - samples[first].count[tenant];
    share = real'(samples[$].count[BACKLOGGED] - samples[first].count[BACKLOGGED]) / real'(total);
    $display("rejoining: backlogged share %0.4f, rejoining jobs %0d %0d %0d, array cycles charged %0d", share,
             rejoined[5], rejoined[6], rejoined[7], total);
    check(share >= 0.25 - TOLERANCE, $sformatf("backlogged tenant got %0.4f of the array", share));
    for (int tenant = 5; tenant <= 7; tenant++) check(rejoined[tenant] > 10, $sformatf("tenant %0d rejoined %0d times", tenant, rejoined[tenant]));
    check(mem.protocol_errors == 0, "AXI4 protocol errors");
    check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
    check(irq_mon.errors == 0, "interrupt errors");
    finish("fairness");
  endtask
end
