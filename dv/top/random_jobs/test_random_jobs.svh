// Seeded random job mixes on up to four tenants, one of them faulty in some seeds
if (1) begin : random_jobs
  localparam longint BATCH_LIMIT = 40_000_000;

  typedef struct {
    int unsigned job_id;
    range_t span;
  } job_error_t;

  int case_seed;
  int faulty;
  int weights[16];
  job_error_t job_errors[$];
  string failed_cases[$];

  // Case names, one a line, written by the prepare script
  task automatic read_list(string path, ref string names[$]);
    int handle = $fopen(path, "r");
    string text;
    string name;
    if (handle == 0) $fatal(1, "cannot open case list %s", path);
    while ($fgets(text, handle) > 0) begin
      if ($sscanf(text, "%s", name) == 1) names.push_back(name);
    end
    $fclose(handle);
    if (names.size() == 0) $fatal(1, "case list %s is empty", path);
  endtask

  task automatic read_plan(string name);
    int handle = $fopen({name, ".plan"}, "r");
    string text;
    string kind;
    int fields;
    if (handle == 0) $fatal(1, "cannot open %s.plan", name);
    while ($fgets(text, handle) > 0) begin
      if (text.len() < 2 || text.substr(0, 0) == "#") continue;
      void'($sscanf(text, "%s", kind));
      if (kind == "seed") begin
        fields = $sscanf(text, "%s %d", kind, case_seed);
        if (fields != 2) $fatal(1, "unparsed plan line: %s", text);
      end else if (kind == "memory") begin
        fields = $sscanf(text, "%s %d %d %d", kind, mem.latency_min, mem.latency_max, mem.backpressure_pct);
        if (fields != 4) $fatal(1, "unparsed plan line: %s", text);
      end else if (kind == "faulty") begin
        if ($sscanf(text, "%s %d", kind, faulty) != 2) $fatal(1, "unparsed plan line: %s", text);
      end else if (kind == "weight") begin
        int tenant;
        int weight;
        if ($sscanf(text, "%s %d %d", kind, tenant, weight) != 3) $fatal(1, "unparsed plan line: %s", text);
        weights[tenant] = weight;
      end else if (kind == "error") begin
        job_error_t entry;
        if ($sscanf(text, "%s %h %h %h", kind, entry.job_id, entry.span.first, entry.span.last) != 4) begin
          $fatal(1, "unparsed plan line: %s", text);
        end
        job_errors.push_back(entry);
      end else if (kind == "skip") begin
        range_t span;
        if ($sscanf(text, "%s %h %h", kind, span.first, span.last) != 3) $fatal(1, "unparsed plan line: %s", text);
        skip_ranges.push_back(span);
      end else begin
        $fatal(1, "unparsed plan line: %s", text);
      end
    end
    $fclose(handle);
  endtask

  // Bench state back to a fresh start between cases
  task automatic clear_case();
    got_records.delete();
    want_records.delete();
    skip_ranges.delete();
    job_errors.delete();
    foreach (weights[tenant]) weights[tenant] = 0;
    faulty = -1;
    case_seed = 1;
    completion_writes = 0;
    mem.image = new;
    mem.error_ranges.delete();
  endtask

  // Expected record and image of one job, with its own bus errors
  task automatic predict(int index);
    range_t none[$];
    range_t failing[$];
    foreach (job_errors[entry]) begin
      if (job_errors[entry].job_id == list.jobs[index].job_id) failing.push_back(job_errors[entry].span);
    end
    expect_job(index, none, failing);
  endtask

  // The model's records against the compressor's, then the faulty tenant's registers
  task automatic check_faulty();
    int failures = 0;
    int jobs = 0;
    logic [31:0] value;
    longint unsigned charged;
    foreach (list.expects[index]) begin
      cpl_t want = list.expects[index];
      if (!want_records.exists(want.job_id)) begin
        check(0, $sformatf("no prediction for job %0h", want.job_id));
        continue;
      end
      check(want_records[want.job_id] == want,
            $sformatf("job %0h: model predicts %0d/%0h/%0d/%0d, compressor %0d/%0h/%0d/%0d", want.job_id,
                      want_records[want.job_id].status, want_records[want.job_id].field,
                      want_records[want.job_id].layer, want_records[want.job_id].frame, want.status, want.field,
                      want.layer, want.frame));
    end
    check(list.expects.size() == list.jobs.size(), "case has no expected record for every job");
    if (faulty < 0) return;

    foreach (list.jobs[index]) begin
      if (list.jobs[index].tenant != faulty) continue;
      jobs++;
      if (want_records[list.jobs[index].job_id].status != ST_OK) failures++;
    end
    read_tenant(faulty, "ERR_STATUS", value);
    check(value == (failures != 0 ? regs("ERR_JOB_ERROR") : 0),
          $sformatf("ERR_STATUS of faulty tenant %0d reads %h after %0d failed jobs", faulty, value, failures));
    read_tenant(faulty, "DRING_HEAD", value);
    check(value == 32'(tail[faulty]), $sformatf("DRING_HEAD of faulty tenant %0d reads %0d", faulty, value));
    check_counter(faulty, "JOBS_LO", jobs);
    check_counter(faulty, "ERRORS_LO", failures);
    check_counter(faulty, "DENIALS_LO", 0);

    // Failed jobs keep the charge of the steps dispatched before the failure
    lite.reg_read64(tenant_reg(faulty, "ARRAY_CYCLES_LO"), charged);
    check(charged >= longint'(want_charge[faulty]),
          $sformatf("ARRAY_CYCLES of faulty tenant %0d reads %0d, below the %0d of its clean jobs", faulty, charged,
                    want_charge[faulty]));
  endtask

  task automatic run_random(string name);
    int errors_at_start = errors;
    logic [15:0] tenants = '0;
    logic [15:0] clean;
    int last_batch = 0;
    longint start;
    longint bursts_at_start;
    longint masked_at_start;

    clear_case();
    read_plan(name);
    reset_block();

    // Every stream restarts from the case's seed once the block is back out of reset, and the
    // figures of the case count from there, so the case logs as it would alone
    seed_streams(case_seed);
    start = cycle;
    bursts_at_start = bursts_checked;
    masked_at_start = masked_irq_cycles;
    load_case(name);
    check_identity();
    foreach (list.tenants[index]) begin
      tenants[list.tenants[index].tenant] = 1;
      setup_tenant(list.tenants[index], weights[list.tenants[index].tenant]);
    end
    clean = tenants;
    if (faulty >= 0) clean[faulty] = 0;
    irq_mon.allowed = tenants;
    foreach (job_errors[entry]) begin
      mem.add_error_range(job_errors[entry].span.first, job_errors[entry].span.last - 1, 0, 2'b10);
    end
    $display("case %s: %0d jobs on tenants %h, faulty tenant %0d, latency 1 to %0d, back-pressure %0d%%", name,
             list.jobs.size(), tenants, faulty, mem.latency_max, mem.backpressure_pct);

    // A seed may leave a batch empty
    foreach (list.jobs[index]) if (list.jobs[index].batch > last_batch) last_batch = list.jobs[index].batch;
    for (int batch = 0; batch <= last_batch; batch++) begin
      logic [15:0] mask;
      int count = batch_jobs(batch, mask);
      if (count == 0) continue;
      post_batch(batch);
      collect(mask, count, BATCH_LIMIT);
      foreach (list.jobs[index]) if (list.jobs[index].batch == batch) predict(index);
    end

    check_outcome(clean);
    check_faulty();
    $display("case %s: %0d cycles, %0d bursts, %0d tenant cycles with INT_ENABLE zero, %0d checks failed", name,
             cycle - start, bursts_checked - bursts_at_start, masked_irq_cycles - masked_at_start,
             errors - errors_at_start);
    if (errors != errors_at_start) failed_cases.push_back(name);
  endtask

  task automatic test_random_jobs();
    string names[$];
    watchdog_limit = 400_000_000;
    settings_from_plusargs();
    read_list("random_jobs.list", names);
    foreach (names[index]) run_random(names[index]);
    foreach (failed_cases[index]) $display("FAILED %s", failed_cases[index]);
    finish("random_jobs");
  endtask
end
