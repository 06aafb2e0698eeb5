// One tenant draws every fault and a reset while two others run, pnr build
if (1) begin : isolation
  localparam int OFFENDER = 3;
  localparam int FIRST = 6;
  localparam int SECOND = 11;
  localparam int RING = 16;
  localparam longint SMALL_CHARGE = 256;

  // Waits of the two other tenants. Neither readiness nor dispatch is seen at the ports, so we
  // bound both from outside. A dispatch adds the step's charge to ARRAY_CYCLES, which a second
  // process polls, so each dispatch lies between the issue of one read and the end of the next.
  // A step (0, t) is ready only after every write of step (0, t - 1) has its B response, so the
  // last B of output frame t - 1 is a lower bound on its readiness, and frame 0 is ready no
  // earlier than the read of the job's layer descriptor. The k-th dispatch of a tenant cannot
  // have waited from before the k-th of these bounds or before its previous dispatch.
  //
  // The operand loader takes steps in dispatch order, so the reads of x_t at frame starts give
  // the exact order of the steps of tenants 6 and 11, which were never killed. Their steps are
  // counted by that order and the offender's by overlapping poll windows. Every error of the
  // method lengthens the wait.
  //
  // Start-time fair queueing lets a tenant with shorter steps run more than one of them while a
  // backlogged tenant waits. With equal weights, as here, while tenant X with steps of c_X array
  // cycles waits, another tenant B is dispatched only while its start tag is at most X's, and
  // X's tag is at most one step of X ahead of the virtual time, so B runs at most 1 + c_X / c_B
  // steps of c_B cycles. For a newcomer, whose tag is the virtual time, that is one step.
  typedef struct {
    int tenant;
    longint after;
    longint by;
    int order;
  } dispatch_t;

  typedef struct {
    int id;
    addr_t addr;
    longint cycle;
  } read_issue_t;

  dispatch_t dispatches[$];
  read_issue_t desc_reads[$];
  read_issue_t operand_reads[$];
  bit polling = 0;
  longint step_charge[16];
  int literal_exceeded = 0;

  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready && (m_axi_arid == 0 || m_axi_arid == 3)) begin
      automatic read_issue_t entry;
      entry.id = int'(m_axi_arid);
      entry.addr = addr_t'(m_axi_araddr);
      entry.cycle = cycle;
      if (m_axi_arid == 0) desc_reads.push_back(entry);
      else operand_reads.push_back(entry);
    end
  end

  // Steps in a rise of ARRAY_CYCLES; the offender's small LSTM jobs charge less than the others
  function automatic int steps_in(int tenant, longint rise);
    if (tenant != OFFENDER) begin
      check(rise % step_charge[tenant] == 0, $sformatf("tenant %0d charged %0d", tenant, rise));
      return int'(rise / step_charge[tenant]);
    end
    check(rise % SMALL_CHARGE == 0, $sformatf("offender charged %0d", rise));
    return int'(rise / step_charge[OFFENDER] + rise % step_charge[OFFENDER] / SMALL_CHARGE);
  endfunction

  task automatic poll_dispatches(int tenants[3]);
    longint seen[3];
    longint issued[3];
    foreach (tenants[index]) begin
      seen[index] = 0;
      issued[index] = cycle;
    end
    while (polling) begin
      foreach (tenants[index]) begin
        logic [31:0] value;
        logic [1:0] resp;
        longint started = cycle;
        lite.read(17'(tenant_reg(tenants[index], "ARRAY_CYCLES_LO")), value, resp);
        if (resp != 0) continue;
        if (longint'(value) != seen[index]) begin
          automatic dispatch_t entry;
          entry.tenant = tenants[index];
          entry.after = issued[index];
          entry.by = cycle;
          entry.order = -1;
          repeat (steps_in(tenants[index], longint'(value) - seen[index])) begin
            dispatches.push_back(entry);
          end
        end
        seen[index] = longint'(value);
        issued[index] = started;
      end
      @(negedge clk);
    end
  endtask

  // Lower bounds on the readiness of every step of a tenant's jobs, in time order
  function automatic void ready_bounds(int tenant, ref longint bounds[$]);
    foreach (list.jobs[index]) begin
      job_t job;
      layer_t layer;
      int width;
      addr_t layer_desc;
      longint found = -1;
      bit fetching = 0;
      if (list.jobs[index].tenant != tenant) continue;
      job = model.read_job(list.jobs[index].desc);
      layer = model.read_layer(job.model_ptr + 64);
      width = model.output_width(layer);
      layer_desc = job.model_ptr + 64;
      foreach (desc_reads[read]) begin
        if (desc_reads[read].addr == list.jobs[index].desc) fetching = 1;
        if (fetching && desc_reads[read].addr <= layer_desc &&
            desc_reads[read].addr + 128 > layer_desc) begin
          found = desc_reads[read].cycle;
          break;
        end
      end
      check(found >= 0, $sformatf("no layer descriptor read seen for job %0h",
                                  list.jobs[index].job_id));
      bounds.push_back(found);
      for (int frame = 1; frame < job.frames; frame++) begin
        addr_t first = job.output_ptr + addr_t'(64 * (frame - 1) * width);
        addr_t last = first + addr_t'(64 * width);
        longint latest = -1;
        foreach (write_log[entry]) begin
          if (write_log[entry].addr < last &&
              write_log[entry].addr + addr_t'(64 * (write_log[entry].len + 1)) > first &&
              write_log[entry].b_cycle > latest) begin
            latest = write_log[entry].b_cycle;
          end
        end
        check(latest >= 0, $sformatf("no write seen of frame %0d of job %0h", frame - 1,
                                     list.jobs[index].job_id));
        bounds.push_back(latest);
      end
    end
    bounds.sort();
  endfunction

  // Order of the steps of the two tenants from the x_t reads at their frame starts
  function automatic bit frame_start(int tenant, addr_t addr);
    job_t job;
    layer_t layer;
    longint stride;
    int index = -1;
    foreach (list.jobs[entry]) if (list.jobs[entry].tenant == tenant) index = entry;
    job = model.read_job(list.jobs[index].desc);
    layer = model.read_layer(job.model_ptr + 64);
    stride = 64 * longint'(layer.width_in);
    return addr >= job.input_ptr && addr < job.input_ptr + addr_t'(stride * job.frames) &&
           (addr - job.input_ptr) % stride == 0;
  endfunction

  task automatic order_dispatches(int tenants[2]);
    int order = 0;
    int next[16];
    foreach (tenants[index]) next[tenants[index]] = 0;
    foreach (operand_reads[read]) begin
      foreach (tenants[index]) begin
        int tenant = tenants[index];
        if (!frame_start(tenant, operand_reads[read].addr)) continue;
        while (next[tenant] < dispatches.size() && dispatches[next[tenant]].tenant != tenant) begin
          next[tenant]++;
        end
        if (next[tenant] < dispatches.size()) begin
          dispatches[next[tenant]].order = order;
          next[tenant]++;
        end
        order++;
      end
    end
    foreach (dispatches[index]) begin
      if (dispatches[index].tenant == tenants[0] || dispatches[index].tenant == tenants[1]) begin
        check(dispatches[index].order >= 0,
              $sformatf("dispatch of tenant %0d at %0d has no operand load",
                        dispatches[index].tenant, dispatches[index].by));
      end
    end
  endtask

  // Steps of each other tenant dispatched while a tenant waited
  task automatic check_waits(int tenant, int others[2]);
    longint bounds[$];
    dispatch_t own[$];
    int worst[2] = '{0, 0};
    longint longest = 0;
    ready_bounds(tenant, bounds);
    foreach (dispatches[index]) begin
      if (dispatches[index].tenant == tenant) own.push_back(dispatches[index]);
    end
    check(own.size() == bounds.size(), $sformatf("tenant %0d: %0d dispatches seen for %0d steps",
                                                 tenant, own.size(), bounds.size()));
    foreach (own[step]) begin
      longint start;
      if (step >= bounds.size()) break;
      start = bounds[step];
      if (step > 0 && own[step-1].after > start) start = own[step-1].after;
      if (own[step].by - start > longest) longest = own[step].by - start;
      foreach (others[other]) begin
        int count = 0;
        int allowed;
        string waited;
        longint smallest = others[other] == OFFENDER ? SMALL_CHARGE : step_charge[others[other]];
        foreach (dispatches[index]) begin
          dispatch_t entry = dispatches[index];
          if (entry.tenant != others[other] || entry.by <= start) continue;
          if (entry.order >= 0) begin
            if (entry.order < own[step].order &&
                (step == 0 || entry.order > own[step-1].order)) begin
              count++;
            end
          end else if (entry.after < own[step].by) begin
            count++;
          end
        end
        allowed = 1 + int'(step_charge[tenant] / smallest);
        if (count > worst[other]) worst[other] = count;
        if (count > 1) literal_exceeded++;
        waited = $sformatf("tenant %0d waited from %0d to %0d", tenant, start, own[step].by);
        check(count <= allowed, $sformatf("%s through %0d steps of tenant %0d, %0d allowed", waited,
                                          count, others[other], allowed));
      end
    end
    $display("waits of tenant %0d: %0d steps, longest %0d cycles, %s", tenant, own.size(), longest,
             $sformatf("at most %0d steps of tenant %0d and %0d of tenant %0d", worst[0], others[0],
                       worst[1], others[1]));
  endtask

  // Outputs and records of the first run, kept for the run without the offender
  bnp_mem_image first_image;
  logic [127:0] first_records[int unsigned];

  // The 16 bytes of a job's record in a tenant's completion ring, found by job ID
  function automatic bit ring_record(int tenant, int unsigned job_id, output logic [127:0] record);
    addr_t addr = record_addr(tenant, job_id);
    record = '0;
    if (addr == 0) return 0;
    record = {mem.image.read_le(addr + 8, 8), mem.image.read_le(addr, 8)};
    return 1;
  endfunction

  // A wait that the wait-bound monitor checks can see at most one step of each of the two
  // other tenants (interface specification, section Scheduling), and no step of this test
  // charges half of QUANTUM, so WAIT_OVERRUN must stay clear
  task automatic expect_no_overrun(string what);
    logic [31:0] value;
    logic [31:0] quantum;
    longint largest = 0;
    foreach (list.jobs[index]) begin
      job_t job = model.read_job(list.jobs[index].desc);
      layer_t layer = model.read_layer(job.model_ptr + 64);
      longint charge = model.step_charge(layer);
      if (charge > largest) largest = charge;
    end
    lite.reg_read(regs("QUANTUM"), quantum);
    check(2 * largest <= longint'(quantum),
          $sformatf("%s: steps of %0d array cycles against QUANTUM %0d", what, largest, quantum));
    lite.reg_read(regs("STATUS"), value);
    check((value & regs("STATUS_WAIT_OVERRUN")) == 0,
          $sformatf("%s: STATUS reads %h, WAIT_OVERRUN set", what, value));
    $display("%s: STATUS reads %h, steps of at most %0d array cycles, QUANTUM %0d", what, value,
             largest, quantum);
  endtask

  function automatic string output_owner(addr_t addr, range_t spans[$], int unsigned owners[$]);
    foreach (spans[index]) begin
      if (addr >= spans[index].first && addr < spans[index].last) begin
        return $sformatf("output of job %0h", owners[index]);
      end
    end
    return "outside their outputs";
  endfunction

  // Memory outside the offender's window, byte by byte, and the two tenants' records, between
  // the run with the offender and the run without it. The rings are compared by job ID, because
  // records are posted in the order jobs end and that order may change with the timing.
  task automatic compare_runs(logic [15:0] others);
    range_t skipped[$];
    range_t spans[$];
    int unsigned owners[$];
    addr_t all_lines[addr_t];
    int differences = 0;
    int lines = 0;
    int records = 0;
    longint output_bytes = 0;
    range_t offender_window = window_of(OFFENDER);
    string pair = "runs with and without the offender";

    skipped.push_back(offender_window);
    foreach (list.tenants[info]) begin
      if (others[list.tenants[info].tenant]) skipped.push_back(completion_ring(list.tenants[info]));
    end
    foreach (list.jobs[index]) begin
      range_t written[$];
      if (!others[list.jobs[index].tenant]) continue;
      job_written(list.jobs[index].desc, written);
      foreach (written[span]) begin
        spans.push_back(written[span]);
        owners.push_back(job_id_of(index));
        output_bytes += longint'(written[span].last - written[span].first);
      end
    end
    check(output_bytes > 0, "no output region of the two tenants to compare");

    // Memory
    foreach (first_image.lines[line]) all_lines[line] = line;
    foreach (mem.image.lines[line]) all_lines[line] = line;
    foreach (all_lines[line]) begin
      line_t kept = first_image.get_line(line);
      line_t again = mem.image.get_line(line);
      if ((line << 6) < offender_window.first || (line << 6) >= offender_window.last) lines++;
      if (kept == again) continue;
      for (int index = 0; index < 64; index++) begin
        addr_t addr = (line << 6) + addr_t'(index);
        if (kept[8*index+:8] == again[8*index+:8] || in_ranges(addr, skipped)) continue;
        differences++;
        if (differences <= 10) begin
          $display("runs differ at %010h (tenant %0d, %s): %02h with the offender, %02h without",
                   addr, tenant_of(addr), output_owner(addr, spans, owners), kept[8*index+:8],
                   again[8*index+:8]);
        end
      end
    end
    check(differences == 0,
          $sformatf("%0d bytes outside the offender's window differ between the runs",
                    differences));

    // Records
    foreach (list.jobs[index]) begin
      int tenant = list.jobs[index].tenant;
      int unsigned job_id = job_id_of(index);
      string job_name = $sformatf("job %0h of tenant %0d", job_id, tenant);
      logic [127:0] again;
      if (!others[tenant]) continue;
      if (!first_records.exists(job_id)) begin
        check(0, $sformatf("no record of %s kept from the run with the offender", job_name));
      end else if (!ring_record(tenant, job_id, again)) begin
        check(0, $sformatf("no record of %s in the run without the offender", job_name));
      end else begin
        records++;
        check(again == first_records[job_id],
              $sformatf("record of %s reads %032h with the offender, %032h without", job_name,
                        first_records[job_id], again));
      end
    end
    $display("%s: %0d lines outside its window, %0d bytes of them outputs", pair, lines,
             output_bytes);
    $display("%s: %0d bytes differ, %0d of %0d records compared", pair, differences, records,
             first_records.size());
  endtask

  task automatic test_isolation();
    logic [31:0] value;
    logic [15:0] everyone;
    logic [15:0] others;
    range_t own[$];
    range_t none[$];
    range_t failing[$];
    int index;
    int others_jobs;
    longint reset_cycle;
    longint start;
    longint unsigned denials;
    layer_t layer;
    job_t job;
    range_t span;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("isolation");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    foreach (list.tenants[info]) setup_tenant(list.tenants[info], 4);
    everyone = (16'h1 << OFFENDER) | (16'h1 << FIRST) | (16'h1 << SECOND);
    others = (16'h1 << FIRST) | (16'h1 << SECOND);
    irq_mon.allowed = everyone;
    own.push_back(window_of(OFFENDER));
    foreach (list.jobs[job_entry]) begin
      job = model.read_job(list.jobs[job_entry].desc);
      layer = model.read_layer(job.model_ptr + 64);
      step_charge[list.jobs[job_entry].tenant] = model.step_charge(layer);
    end
    polling = 1;
    fork
      poll_dispatches('{FIRST, SECOND, OFFENDER});
    join_none

    // The other two tenants run every job they have
    others_jobs = 0;
    foreach (list.jobs[job_entry]) begin
      if (list.jobs[job_entry].tenant != OFFENDER) begin
        expect_plain(job_entry);
        others_jobs++;
      end
    end
    ring_doorbell(FIRST, 6);
    ring_doorbell(SECOND, 6);

    // Weight pointer into another tenant's window
    index = job_index(OFFENDER, 0);
    expect_job(index, own, none);
    check(want_records[job_id_of(index)].status == ST_WINDOW,
          "model gives no window denial for the first job");
    ring_doorbell(OFFENDER, 1);
    wait_record(job_id_of(index), everyone, 400_000);

    // End-of-row flag one group early
    index = job_index(OFFENDER, 1);
    expect_job(index, own, none);
    check(want_records[job_id_of(index)].status == ST_FORMAT,
          "model gives no format fault for the second job");
    ring_doorbell(OFFENDER, 2);
    wait_record(job_id_of(index), everyone, 400_000);

    // SLVERR on the second half of the weights
    index = job_index(OFFENDER, 2);
    job = model.read_job(list.jobs[index].desc);
    layer = model.read_layer(job.model_ptr + 64);
    span.first = layer.gate_wptr + 64 * 100;
    span.last = layer.gate_wptr +
                model.weight_span(layer.gate_fmt, layer.cells * 4, layer.k_x + layer.k_h);
    failing.push_back(span);
    mem.add_error_range(span.first, span.last - 1, 0, 2'b10);
    expect_job(index, own, failing);
    check(want_records[job_id_of(index)].status == ST_BUS,
          "model gives no bus error for the third job");
    ring_doorbell(OFFENDER, 3);
    wait_record(job_id_of(index), everyone, 400_000);
    mem.error_ranges.delete();

    // A clean job of the offender between the faults
    index = job_index(OFFENDER, 3);
    expect_plain(index);
    ring_doorbell(OFFENDER, 4);
    wait_record(job_id_of(index), everyone, 400_000);
    read_tenant(OFFENDER, "ERR_STATUS", value);
    check(value == regs("ERR_JOB_ERROR"),
          $sformatf("offender ERR_STATUS reads %h after three failed jobs", value));
    check_counter(OFFENDER, "ERRORS_LO", 3);
    check_counter(OFFENDER, "JOBS_LO", 4);
    lite.reg_read64(tenant_reg(OFFENDER, "DENIALS_LO"), denials);
    check(denials >= 1, "no denial counted for the pointer outside the window");

    // Two long jobs hold both slots, three more wait, then two bad doorbells
    ring_doorbell(OFFENDER, 6);
    poll_register(tenant_reg(OFFENDER, "DRING_HEAD"), 32'hFFFF, 6, 200_000, "offender head");
    ring_doorbell(OFFENDER, 9);
    lite.reg_write(tenant_reg(OFFENDER, "DRING_TAIL"), RING);
    lite.reg_write(tenant_reg(OFFENDER, "DRING_TAIL"), 6);
    expect_err_status(OFFENDER, regs("ERR_DB_RANGE") | regs("ERR_DB_OVERRUN"));
    expect_tenant(OFFENDER, "DRING_TAIL", 9);
    expect_tenant(OFFENDER, "DRING_HEAD", 6);
    read_tenant(OFFENDER, "ERR_STATUS", value);
    check(value == (regs("ERR_JOB_ERROR") | regs("ERR_DB_RANGE") | regs("ERR_DB_OVERRUN")),
          $sformatf("offender ERR_STATUS reads %h after the bad doorbells", value));
    read_tenant(OFFENDER, "INT_STATUS", value);
    check(value[1] == 1'b1,
          $sformatf("offender INT_STATUS reads %h after the bad doorbells", value));
    check(irq[OFFENDER] === 1'b1, "offender irq low after the bad doorbells");
    check_counter(OFFENDER, "ERRORS_LO", 5);

    // Reset with the offender's bursts in flight at a long latency
    mem.latency_min = 1000;
    mem.latency_max = 1500;
    wait_cycles(300);
    start = cycle;
    while (bursts_open(OFFENDER) == 0) begin
      @(negedge clk);
      if (cycle - start > 200_000) $fatal(1, "offender never had a burst in flight");
    end
    lite.reg_write(regs("RESET"), 32'h1 << OFFENDER);
    reset_cycle = cycle;
    lite.reg_read(regs("IN_RESET"), value);
    check(value == 32'h1 << OFFENDER, $sformatf("IN_RESET reads %h right after RESET", value));
    lite.reg_read(regs("RESET"), value);
    check(value == 32'h1 << OFFENDER, $sformatf("RESET reads %h right after RESET", value));
    expect_slverr_read(tenant_reg(OFFENDER, "DRING_HEAD"), "offender page in reset");
    expect_slverr_write(tenant_reg(OFFENDER, "INT_ENABLE"), 3, "offender page in reset");
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - reset_cycle > 100_000) $fatal(1, "IN_RESET never cleared");
      if (value[OFFENDER]) continue;
      check(bursts_open(OFFENDER) == 0,
            $sformatf("IN_RESET cleared with %0d reads and %0d writes of the tenant open",
                      reads_open[OFFENDER], writes_open[OFFENDER]));
    end while (value[OFFENDER]);
    $display("offender reset took %0d cycles", cycle - reset_cycle);
    mem.latency_min = 1;
    mem.latency_max = 200;

    // Rings and interrupt state cleared, setup and counters kept
    expect_tenant(OFFENDER, "DRING_HEAD", 0);
    expect_tenant(OFFENDER, "DRING_TAIL", 0);
    expect_tenant(OFFENDER, "CRING_PROD", 0);
    expect_tenant(OFFENDER, "CRING_CONS", 0);
    expect_tenant(OFFENDER, "INT_STATUS", 0);
    expect_tenant(OFFENDER, "ERR_STATUS", 0);
    expect_tenant(OFFENDER, "INT_ENABLE", 0);
    expect_tenant(OFFENDER, "DRING_SIZE", RING);
    expect_tenant(OFFENDER, "DRING_BASE_LO",
                  32'(list.tenants[list.find_tenant(OFFENDER)].dring) & 32'hFFFF_FFC0);
    expect_tenant(OFFENDER, "CRING_SIZE", list.tenants[list.find_tenant(OFFENDER)].cring_size);
    check_counter(OFFENDER, "JOBS_LO", 4);
    check_counter(OFFENDER, "ERRORS_LO", 5);
    wait_cycles(4);
    check(irq[OFFENDER] === 1'b0, "offender irq high after its reset");
    forget_job(job_index(OFFENDER, 4));
    forget_job(job_index(OFFENDER, 5));

    // The others finish; nothing of the offender completes after the reset
    wait_records(4 + others_jobs, others, 2_000_000);
    wait_cycles(2000);
    foreach (completion_aws[entry]) begin
      check(!(completion_aws[entry].tenant == OFFENDER &&
              completion_aws[entry].cycle > reset_cycle),
            $sformatf("completion write of the offender at cycle %0d, after its reset",
                      completion_aws[entry].cycle));
    end
    for (int slot = 0; slot < 4; slot++) begin
      automatic cpl_t got = got_records[job_id_of(job_index(OFFENDER, slot))];
      $display("offender job %0h: status %0d field %0h layer %0d frame %0d", got.job_id,
               got.status, got.field, got.layer, got.frame);
    end
    polling = 0;
    wait_cycles(200);
    order_dispatches('{FIRST, SECOND});
    check_waits(FIRST, '{SECOND, OFFENDER});
    check_waits(SECOND, '{FIRST, OFFENDER});
    $display("waits with more than one step of another tenant: %0d", literal_exceeded);
    tail[OFFENDER] = 0;
    check_outcome(others);
    expect_no_overrun("run with the offender");

    // Keep the two tenants' outputs and records
    first_image = mem.image.copy();
    foreach (list.jobs[job_entry]) begin
      int tenant = list.jobs[job_entry].tenant;
      int unsigned job_id = job_id_of(job_entry);
      logic [127:0] record;
      if (tenant == OFFENDER) continue;
      if (ring_record(tenant, job_id, record)) first_records[job_id] = record;
    end

    // The same jobs again from a block reset and a fresh image, with the offender left out. The
    // image is emptied before the case is loaded, because loading only sets the lines of the file
    // and the outputs of the first run would otherwise stay in place.
    reset_block();
    mem.image.lines.delete();
    skip_ranges.delete();
    want_records.delete();
    got_records.delete();
    load_case("isolation");
    check_identity();
    foreach (list.tenants[info]) begin
      if (list.tenants[info].tenant != OFFENDER) setup_tenant(list.tenants[info], 4);
    end
    irq_mon.allowed = others;
    foreach (list.jobs[job_entry]) begin
      if (list.jobs[job_entry].tenant != OFFENDER) expect_plain(job_entry);
    end
    ring_doorbell(FIRST, 6);
    ring_doorbell(SECOND, 6);
    wait_records(others_jobs, others, 2_000_000);
    wait_cycles(2000);
    check_outcome(others);
    expect_no_overrun("run without the offender");
    compare_runs(others);
    finish("isolation");
  endtask
end
