// Body of the client_stalls tests, included in a named block that defines TEST_NAME
localparam int FETCH_TENANTS = 4;
localparam int STREAM_TENANT = 4;
localparam int FETCH_CLEAN = 4;
localparam int FETCH_INVALID = 4;
localparam int STREAM_JOBS = 14;
localparam int ATTEMPTS = 3;
localparam int FIXED_LATENCY = 64;
localparam longint LIMIT = 1_000_000;

// Clients as counted below
localparam int DESC = 0;
localparam int BIAS = 1;
localparam int STATE_WR = 2;
localparam int COMPLETION = 3;
string client_names[4] = '{"descriptor read", "bias read", "state write", "completion write"};

// Requests held and taken per client, on edges with both resets released
longint stalls[4] = '{0, 0, 0, 0};
longint accepts[4] = '{0, 0, 0, 0};

always @(posedge clk) begin
  if (rst_n && axi_rst_n) begin
    automatic logic [3:0] valid = {dut.cpl_wr.req_valid, dut.st_wr.req_valid, dut.bias_rd.req_valid,
                                   dut.desc_rd.req_valid};
    automatic logic [3:0] ready = {dut.cpl_wr.req_ready, dut.st_wr.req_ready, dut.bias_rd.req_ready,
                                   dut.desc_rd.req_ready};
    for (int client = 0; client < 4; client++) begin
      if (valid[client] && !ready[client]) stalls[client]++;
      if (valid[client] && ready[client]) accepts[client]++;
    end
  end
end

logic [15:0] fetch_mask = 16'hF;
logic [15:0] everyone = 16'h1F;
int stream_next = 0;
int stream_failed = 0;
int fetch_errors[FETCH_TENANTS];

// Fetch jobs go to the ring tail from copies taken at the start, because the case places
// each descriptor at its own slot and a retried lineup moves the later ones
byte unsigned fetch_desc[FETCH_TENANTS][FETCH_CLEAN + FETCH_INVALID][64];

task automatic save_fetch_jobs();
  for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) begin
    for (int job = 0; job < FETCH_CLEAN + FETCH_INVALID; job++) begin
      addr_t desc = list.jobs[job_index(tenant, job)].desc;
      for (int offset = 0; offset < 64; offset++) begin
        fetch_desc[tenant][job][offset] = mem.image.get_byte(desc + addr_t'(offset));
      end
    end
  end
endtask

task automatic post_fetch(int tenant, int job);
  int info = list.find_tenant(tenant);
  int index = job_index(tenant, job);
  addr_t desc = list.tenants[info].dring + addr_t'(64 * tail[tenant]);
  for (int offset = 0; offset < 64; offset++) begin
    mem.image.set_byte(desc + addr_t'(offset), fetch_desc[tenant][job][offset]);
    expected_image.set_byte(desc + addr_t'(offset), fetch_desc[tenant][job][offset]);
  end
  list.jobs[index].desc = desc;
  expect_plain(index);
  ring_doorbell(tenant, (tail[tenant] + 1) % list.tenants[info].dring_size);
endtask

function automatic int unsigned fetch_job(int tenant, int job);
  return job_id_of(job_index(tenant, job));
endfunction

task automatic clear_errors(int tenant);
  lite.reg_write(tenant_reg(tenant, "ERR_STATUS"), 32'h1F);
  lite.reg_write(tenant_reg(tenant, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
endtask

task automatic wait_accepts(int client, longint target, string what);
  longint start = cycle;
  while (accepts[client] < target) begin
    @(negedge clk);
    if (cycle - start > LIMIT) $fatal(1, "%s: %0d of %0d %s requests taken", what, accepts[client], target,
                                      client_names[client]);
  end
endtask

// Memory-side reset sampled low at exactly one edge
task automatic memory_pulse();
  axi_rst_n = 0;
  @(negedge clk);
  axi_rst_n = 1;
endtask

// The job reads of the four fetch tenants wait behind a closed AR channel, then go out
// together at a fixed latency. Their model and layer-table reads follow in step, and each
// layer table straddles a page, so the splitter spends two cycles on it while the next
// contexts' requests arrive.
task automatic fetch_lineup(int job);
  longint taken = accepts[DESC];
  mem.latency_min = FIXED_LATENCY;
  mem.latency_max = FIXED_LATENCY;
  mem.backpressure_pct = 0;
  mem.ar_closed = 1;
  for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) post_fetch(tenant, job);
  wait_accepts(DESC, taken + FETCH_TENANTS, "lineup");
  wait_cycles(20);
  mem.ar_closed = 0;
endtask

task automatic descriptor_stalls();
  for (int job = 0; job < ATTEMPTS && stalls[DESC] == 0; job++) begin
    fetch_lineup(job);
    for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) wait_record(fetch_job(tenant, job), fetch_mask, LIMIT);
    $display("%s: lineup of job %0d, %0d descriptor-read stalls", TEST_NAME, job, stalls[DESC]);
  end
endtask

// A stream job with a memory-side reset one edge long, right after a request of the client
// is taken. Every request the client holds is then answered as a bus error, and a request
// the client makes meanwhile waits. The job had a burst in flight, so it ends with a bus
// error in its only layer and frame.
task automatic stream_reset(int client, int after);
  int index = job_index(STREAM_TENANT, stream_next++);
  int unsigned job_id = job_id_of(index);
  cpl_t want;
  mem.latency_min = 20;
  mem.latency_max = 200;
  mem.backpressure_pct = 30;
  ring_doorbell(STREAM_TENANT, stream_next);
  wait_accepts(client, accepts[client] + after, "stream reset");
  memory_pulse();
  wait_record(job_id, everyone, LIMIT);
  want.job_id = job_id;
  want.status = ST_BUS;
  want.field = 0;
  want.layer = 0;
  want.frame = 0;
  want_records[job_id] = want;
  forget_job(index);
  stream_failed++;
  clear_errors(STREAM_TENANT);
endtask

// The bias reset follows the first bias request of the step, while the buffer still has room
// for the second. The state-write reset follows the first of the three runs sealed together
// at every sixteenth column.
task automatic stream_stalls(int client);
  for (int attempt = 0; attempt < ATTEMPTS && stalls[client] == 0; attempt++) begin
    stream_reset(client, client == BIAS ? 1 : 2 + 4 * attempt);
    $display("%s: reset after a %s request, attempt %0d, %0d stalls", TEST_NAME, client_names[client], attempt,
             stalls[client]);
  end
endtask

// Four jobs that fail validation complete together, and the memory-side reset comes right
// after the first completion write is taken. That record is lost with the memory contents,
// while CRING_PROD still moves and CPL_WRITE sets. The later records wait and are written.
task automatic completion_lineup(int job);
  int lost = 0;
  fetch_lineup(job);
  wait_accepts(COMPLETION, accepts[COMPLETION] + 1, "completion lineup");
  memory_pulse();
  for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) begin
    int info = list.find_tenant(tenant);
    int unsigned job_id = fetch_job(tenant, job);
    cpl_t want = want_records[job_id];
    cpl_t got;
    logic [31:0] value;
    poll_register(tenant_reg(tenant, "CRING_PROD"), 32'hFFFF,
                  32'((consumed[tenant] + 1) % list.tenants[info].cring_size), LIMIT, "producer of a fetch tenant");
    got = record_at(tenant, consumed[tenant]);
    read_tenant(tenant, "ERR_STATUS", value);
    expect_err_status(tenant, regs("ERR_JOB_ERROR") | (got.job_id == 0 ? regs("ERR_CPL_WRITE") : 0));
    if (got.job_id == 0) begin
      lost++;
      want_records.delete(job_id);
      check(value == (regs("ERR_JOB_ERROR") | regs("ERR_CPL_WRITE")),
            $sformatf("ERR_STATUS of tenant %0d reads %h after its record was lost", tenant, value));
    end else begin
      got_records[got.job_id] = got;
      check(got == want, $sformatf("tenant %0d completed %0h %0d/%0h/%0d/%0d, expected %0h %0d/%0h/%0d/%0d", tenant,
                                   got.job_id, got.status, got.field, got.layer, got.frame, want.job_id, want.status,
                                   want.field, want.layer, want.frame));
      check(value == regs("ERR_JOB_ERROR"), $sformatf("ERR_STATUS of tenant %0d reads %h", tenant, value));
    end
    consumed[tenant] = (consumed[tenant] + 1) % list.tenants[info].cring_size;
    lite.reg_write(tenant_reg(tenant, "CRING_CONS"), 32'(consumed[tenant]));
    clear_errors(tenant);
    fetch_errors[tenant]++;
  end
  check(lost == 1, $sformatf("%0d completion records lost to the reset, expected 1", lost));
endtask

task automatic completion_stalls();
  for (int job = FETCH_CLEAN; job < FETCH_CLEAN + FETCH_INVALID && stalls[COMPLETION] == 0; job++) begin
    completion_lineup(job);
    $display("%s: completion lineup of job %0d, %0d completion-write stalls", TEST_NAME, job, stalls[COMPLETION]);
  end
endtask

task automatic run_client_stalls();
  watchdog_limit = 20_000_000;
  settings_from_plusargs();
  load_case("client_stalls");
  reset_block();
  check_identity();
  irq_mon.allowed = everyone;
  foreach (list.tenants[index]) setup_tenant(list.tenants[index]);
  foreach (fetch_errors[tenant]) fetch_errors[tenant] = 0;
  save_fetch_jobs();

  // Layer-table reads split at a page, then short memory-side resets for the other clients
  descriptor_stalls();
  stream_stalls(BIAS);
  stream_stalls(STATE_WR);
  completion_stalls();

  // Every tenant runs clean afterwards
  for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) post_fetch(tenant, FETCH_CLEAN - 1);
  expect_plain(job_index(STREAM_TENANT, stream_next++));
  ring_doorbell(STREAM_TENANT, stream_next);
  wait_records(want_records.size(), everyone, LIMIT);

  foreach (stalls[client]) begin
    $display("%s: %0d cycles with a %s request held, %0d taken", TEST_NAME, stalls[client], client_names[client],
             accepts[client]);
    check(stalls[client] > 0, $sformatf("no %s request was ever held by the DMA", client_names[client]));
  end
  check_outcome('0);
  for (int tenant = 0; tenant < FETCH_TENANTS; tenant++) begin
    check_counter(tenant, "JOBS_LO", want_jobs[tenant]);
    check_counter(tenant, "ERRORS_LO", fetch_errors[tenant]);
    check_counter(tenant, "ARRAY_CYCLES_LO", want_charge[tenant]);
  end
  check_counter(STREAM_TENANT, "JOBS_LO", stream_next);
  check_counter(STREAM_TENANT, "ERRORS_LO", stream_failed);
  finish(TEST_NAME);
endtask
