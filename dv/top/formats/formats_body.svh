// Directed format and shape cases, one job each, run in turn with a block reset between them.
// Included inside a test scope that sets TEST_NAME.

string names[$];
bit timed[string];
string failed[$];

task automatic read_names(string path);
  int handle = $fopen(path, "r");
  string text;
  string name;
  string option;
  if (handle == 0) $fatal(1, "cannot open %s", path);
  while ($fgets(text, handle) > 0) begin
    option = "";
    if ($sscanf(text, "%s", name) != 1) continue;
    void'($sscanf(text.substr(name.len(), text.len() - 1), "%s", option));
    names.push_back(name);
    timed[name] = option == "timed";
  end
  $fclose(handle);
  if (names.size() == 0) $fatal(1, "%s lists no case", path);
endtask

// The bench keeps its records and monitors across a block reset, so every case starts them anew
task automatic start_case(string name);
  mem.image.lines.delete();
  skip_ranges.delete();
  got_records.delete();
  want_records.delete();
  completion_writes = 0;
  mem.protocol_errors = 0;
  lite.protocol_errors = 0;
  irq_mon.errors = 0;
  load_case(name);
  reset_block();
endtask

// Rows of few groups are timed on a fixed latency so their rate can be read off
task automatic run_one(string name);
  int first_error = errors;
  int tenant;
  logic [15:0] mask;
  int count;
  longint doorbell;
  longint cycles = -1;
  start_case(name);
  mem.latency_min = timed[name] ? 64 : 1;
  mem.latency_max = timed[name] ? 64 : 300;
  mem.backpressure_pct = timed[name] ? 0 : 20;
  check_identity();
  setup_all_tenants();
  irq_mon.allowed = '0;
  foreach (list.tenants[index]) irq_mon.allowed[list.tenants[index].tenant] = 1;

  count = batch_jobs(0, mask);
  post_batch(0);
  doorbell = lite.last_write_cycle;
  while (got_records.size() < count) begin
    irq_mon.wait_any(mask, 2_000_000, tenant);
    if (tenant < 0) break;
    take_records(tenant);
    if (cycles < 0) cycles = irq_mon.last_rise[tenant] - doorbell;
  end
  check(got_records.size() == count, $sformatf("%s: %0d of %0d completions", name, got_records.size(), count));
  run_reference(0);
  check_results();
  if (errors == first_error) begin
    $display("case %s PASS: doorbell to interrupt %0d cycles, %0d array cycles charged", name, cycles,
             model.charge);
  end else begin
    $display("case %s FAIL: %0d checks failed", name, errors - first_error);
    failed.push_back(name);
  end
endtask

task automatic run_formats();
  watchdog_limit = 60_000_000;
  settings_from_plusargs();
  read_names("formats.list");
  foreach (names[index]) run_one(names[index]);
  $display("%0d of %0d cases passed", names.size() - failed.size(), names.size());
  report_clients(TEST_NAME);
  if (failed.size() != 0) $fatal(1, "failed cases: %p", failed);
  $display("PASS %s", TEST_NAME);
  $finish;
endtask
