// All sixteen tenants at once, one of them faulting, pnr build.
// Every step charges 48 rows on each engine x 22 groups = 1,056 array cycles.
if (1) begin : sixteen_tenants
  localparam int OFFENDER = 9;
  localparam int VICTIM = 4;

  typedef struct {
    addr_t addr;
    int len;
    longint cycle;
  } desc_read_t;

  typedef struct {
    int tenant;
    longint cycle;
  } step_start_t;

  desc_read_t desc_reads[$];

  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid == 0) begin
      automatic desc_read_t entry;
      entry.addr = addr_t'(m_axi_araddr);
      entry.len = int'(m_axi_arlen);
      entry.cycle = cycle;
      desc_reads.push_back(entry);
    end
  end

  // The weight stream reads a step's matrix from its first group on, and it serves steps in
  // dispatch order, so the weight reads at each tenant's own gate pointer give the dispatches in
  // order. The offender's denied job never reaches the bus and has no entry.
  task automatic step_starts(addr_t gate_wptr[16], ref step_start_t starts[$]);
    foreach (weight_reads[index]) begin
      for (int tenant = 0; tenant < 16; tenant++) begin
        if (weight_reads[index].addr == gate_wptr[tenant]) begin
          automatic step_start_t entry;
          entry.tenant = tenant;
          entry.cycle = weight_reads[index].cycle;
          starts.push_back(entry);
        end
      end
    end
  endtask

  // Earliest cycle a tenant can have become a candidate, the issue of the first read of its layer descriptor
  function automatic longint candidate_bound(addr_t layer_desc);
    foreach (desc_reads[index]) begin
      if (desc_reads[index].addr <= layer_desc && desc_reads[index].addr + addr_t'(64 * (desc_reads[index].len + 1)) > layer_desc) begin
        return desc_reads[index].cycle;
      end
    end
    return -1;
  endfunction

  // A newcomer is dispatched after at most one step of each other tenant with work, counted from
  // the candidate bound. Steps started before the bound are not counted.
  task automatic check_newcomer_waits(addr_t gate_wptr[16], longint candidate[16]);
    step_start_t starts[$];
    int expected[16];
    int seen[16];
    int worst = 0;
    int longest_steps = 0;
    longint longest = 0;
    step_starts(gate_wptr, starts);
    foreach (seen[tenant]) begin
      seen[tenant] = 0;
      expected[tenant] = 0;
    end
    foreach (starts[index]) seen[starts[index].tenant]++;
    foreach (list.jobs[index]) begin
      if (list.jobs[index].tenant == OFFENDER && list.jobs[index].slot == 0) continue;
      expected[list.jobs[index].tenant] += model.read_job(list.jobs[index].desc).frames;
    end
    for (int tenant = 0; tenant < 16; tenant++) begin
      check(seen[tenant] == expected[tenant], $sformatf("tenant %0d: %0d steps on the bus for %0d", tenant,
                                                      seen[tenant], expected[tenant]));
    end

    for (int tenant = 0; tenant < 16; tenant++) begin
      int first = -1;
      int from = 0;
      int others[16];
      int total = 0;
      if (tenant == OFFENDER) continue;
      foreach (starts[index]) begin
        if (starts[index].tenant == tenant) begin
          first = index;
          break;
        end
      end
      check(candidate[tenant] >= 0, $sformatf("no layer descriptor read of tenant %0d", tenant));
      if (first < 0 || candidate[tenant] < 0) continue;
      while (from < first && starts[from].cycle < candidate[tenant]) from++;
      foreach (others[other]) others[other] = 0;
      for (int index = from; index < first; index++) others[starts[index].tenant]++;
      foreach (others[other]) begin
        total += others[other];
        if (others[other] > worst) worst = others[other];
        check(others[other] <= 1, $sformatf("tenant %0d waited from %0d to %0d through %0d steps of tenant %0d",
                                            tenant, candidate[tenant], starts[first].cycle, others[other], other));
      end
      if (starts[first].cycle - candidate[tenant] > longest) longest = starts[first].cycle - candidate[tenant];
      if (total > longest_steps) longest_steps = total;
      $display("tenant %0d: candidate from %0d, first step at %0d after %0d steps of others", tenant, candidate[tenant],
               starts[first].cycle, total);
    end
    $display("newcomer waits: longest %0d cycles and %0d steps, at most %0d steps of one other tenant", longest,
             longest_steps, worst);
  endtask

  task automatic test_sixteen_tenants();
    logic [31:0] value;
    logic [15:0] clean;
    longint unsigned denials;
    range_t own[$];
    range_t none[$];
    addr_t gate_wptr[16];
    longint candidate[16];
    int denied;
    job_t job;

    watchdog_limit = 1_000_000;
    settings_from_plusargs();
    load_case("sixteen_tenants");
    mem.latency_min = 20;
    mem.latency_max = 100;
    mem.backpressure_pct = 10;
    reset_block();
    check_identity();
    foreach (list.tenants[info]) setup_tenant(list.tenants[info], 4);
    irq_mon.allowed = 16'hFFFF;
    clean = 16'hFFFF & ~(16'h1 << OFFENDER);

    // Expected records from the model, the offender's against its own window
    own.push_back(window_of(OFFENDER));
    denied = job_index(OFFENDER, 0);
    job = model.read_job(list.jobs[denied].desc);
    check(model.read_layer(job.model_ptr + 64).gate_wptr >= window_of(VICTIM).first &&
          model.read_layer(job.model_ptr + 64).gate_wptr < window_of(VICTIM).last,
          "offender's first job does not point into the victim's window");
    foreach (list.jobs[index]) begin
      if (list.jobs[index].tenant == OFFENDER) expect_job(index, own, none);
      else expect_plain(index);
    end
    check(want_records[job_id_of(denied)].status == ST_WINDOW, "model gives no window denial for the offender");
    foreach (list.jobs[index]) begin
      automatic cpl_t want = want_records[job_id_of(index)];
      if (index == denied) continue;
      check(want.status == ST_OK, $sformatf("model ends job %0h with status %0d", want.job_id, want.status));
    end

    // Every tenant's doorbell, then every record
    for (int tenant = 0; tenant < 16; tenant++) ring_doorbell(tenant, 2);
    wait_records(list.jobs.size(), 16'hFFFF, 800_000);
    $display("all %0d jobs of 16 tenants completed by cycle %0d", list.jobs.size(), cycle);

    // Only the offender's denied job ends in error
    foreach (got_records[job_id]) begin
      automatic cpl_t got = got_records[job_id];
      if (job_id == job_id_of(denied)) continue;
      check(got.status == ST_OK, $sformatf("job %0h completed with status %0d field %0h", job_id, got.status,
                                           got.field));
    end
    check_outcome(clean);
    read_tenant(OFFENDER, "ERR_STATUS", value);
    check(value == regs("ERR_JOB_ERROR"), $sformatf("offender ERR_STATUS reads %h", value));
    check_counter(OFFENDER, "JOBS_LO", 2);
    check_counter(OFFENDER, "ERRORS_LO", 1);
    lite.reg_read64(tenant_reg(OFFENDER, "DENIALS_LO"), denials);
    check(denials >= 1, "no denial counted for the offender");
    expect_tenant(OFFENDER, "DRING_HEAD", 2);

    // No starvation, from the bus
    for (int tenant = 0; tenant < 16; tenant++) begin
      int index = job_index(tenant, tenant == OFFENDER ? 1 : 0);
      job = model.read_job(list.jobs[index].desc);
      gate_wptr[tenant] = model.read_layer(job.model_ptr + 64).gate_wptr;
      candidate[tenant] = candidate_bound(job.model_ptr + 64);
    end
    check_newcomer_waits(gate_wptr, candidate);
    finish("sixteen_tenants");
  endtask
end
