// Case bookkeeping, burst logs and model helpers of the corner-case tests

  localparam int WINDOW_EDGE = 1;
  localparam int SLVERR_SUBJECT = 2;
  localparam int RESET_SUBJECT = 4;
  localparam int CARRY = 5;
  localparam int RESET_NEIGHBOUR = 8;
  localparam int SLVERR_NEIGHBOUR = 9;
  localparam int SATURATION = 12;
  localparam int ZERO_WEIGHT = 13;
  localparam int KEEPER = 14;
  localparam int WEIGHT = 4;
  localparam longint SMALL_STEP = 256;
  localparam longint CARRY_RESET_MASK = 64'h5A;
  localparam int FAIL_LAYER = 1;
  localparam int FAIL_FRAME = 2;
  localparam int FAIL_BEAT = 61;

  typedef struct {
    int id;
    addr_t first;
    addr_t last;
    longint cycle;
    int strobed;
  } burst_t;

  burst_t reads_issued[$];
  burst_t writes_issued[$];
  string failed_cases[$];
  int case_start_errors;
  string case_name;
  int write_data_index = 0;

  // Every burst accepted on the master's AR and AW channels, by byte span, with the count of
  // write beats that carry a strobe
  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready) begin
      automatic burst_t entry;
      entry.id = int'(m_axi_arid);
      entry.first = addr_t'(m_axi_araddr);
      entry.last = entry.first + addr_t'(64 * (int'(m_axi_arlen) + 1)) - 1;
      entry.cycle = cycle;
      entry.strobed = 0;
      reads_issued.push_back(entry);
    end
    if (axi_rst_n && m_axi_awvalid && m_axi_awready) begin
      automatic burst_t entry;
      entry.id = int'(m_axi_awid);
      entry.first = addr_t'(m_axi_awaddr);
      entry.last = entry.first + addr_t'(64 * (int'(m_axi_awlen) + 1)) - 1;
      entry.cycle = cycle;
      entry.strobed = 0;
      writes_issued.push_back(entry);
    end
    if (axi_rst_n && m_axi_wvalid && m_axi_wready && write_data_index < writes_issued.size()) begin
      if (m_axi_wstrb != 0) writes_issued[write_data_index].strobed++;
      if (m_axi_wlast) write_data_index++;
    end
  end

  // Error range armed when a span has been read a given number of times
  bit arm_enabled = 0;
  bit armed = 0;
  addr_t arm_watch = 0;
  int arm_passes = 0;
  int arm_after = 0;
  addr_t arm_first = 0;
  addr_t arm_last = 0;
  longint armed_cycle = -1;

  always @(posedge clk) begin
    if (axi_rst_n && arm_enabled && !armed && m_axi_arvalid && m_axi_arready && m_axi_arid == 1) begin
      if (addr_t'(m_axi_araddr) <= arm_watch && addr_t'(m_axi_araddr) + addr_t'(64 * (int'(m_axi_arlen) + 1)) > arm_watch)
      begin
        arm_passes++;
        if (arm_passes == arm_after) begin
          mem.add_error_range(arm_first, arm_last, 0, 2'b10);
          armed = 1;
          armed_cycle = cycle;
        end
      end
    end
  end

  // Case bookkeeping
  task automatic begin_case(string name, logic [15:0] tenants);
    case_name = name;
    case_start_errors = errors;
    $display("case %s: start at cycle %0d", name, cycle);
    reset_block();
    check_identity();
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.write_latency_min = -1;
    mem.write_latency_max = -1;
    mem.backpressure_pct = 20;
    mem.error_ranges.delete();
    mem.hold_writes = 0;
    foreach (list.tenants[index]) begin
      if (tenants[list.tenants[index].tenant]) setup_tenant(list.tenants[index], WEIGHT);
    end
    irq_mon.allowed = tenants;
  endtask

  task automatic end_case();
    if (errors != case_start_errors) begin
      failed_cases.push_back(case_name);
      $display("case %s: FAIL (%0d checks failed)", case_name, errors - case_start_errors);
    end else begin
      $display("case %s: pass", case_name);
    end
  endtask

  function automatic int tenant_of_job(int unsigned job_id);
    foreach (list.jobs[index]) if (list.jobs[index].job_id == job_id) return list.jobs[index].tenant;
    return -1;
  endfunction

  // Record waits that fail the case instead of the whole run
  task automatic await_record(int unsigned job_id, logic [15:0] mask, longint limit);
    longint start = cycle;
    while (!got_records.exists(job_id)) begin
      int seen;
      irq_mon.wait_any(mask, limit - (cycle - start), seen);
      if (seen < 0) begin
        check(0, $sformatf("%s: no record for job %0h after %0d cycles", case_name, job_id, limit));
        return;
      end
      take_records(seen);
    end
  endtask

  task automatic await_tenant_records(int tenant, int count, longint limit);
    longint start = cycle;
    forever begin
      int have = 0;
      int seen;
      foreach (list.jobs[index]) begin
        if (list.jobs[index].tenant == tenant && got_records.exists(list.jobs[index].job_id)) have++;
      end
      if (have >= count) return;
      irq_mon.wait_any(16'h1 << tenant, limit - (cycle - start), seen);
      if (seen < 0) begin
        check(0, $sformatf("%s: tenant %0d has %0d of %0d records after %0d cycles", case_name, tenant, have, count,
                           limit));
        return;
      end
      take_records(seen);
    end
  endtask

  // Records, image and counters of the case's tenants only, so one case's fault stays its own
  task automatic check_case(logic [15:0] tenants, logic [15:0] clean);
    range_t skip[$];
    int mismatches;
    foreach (skip_ranges[index]) skip.push_back(skip_ranges[index]);
    foreach (list.tenants[index]) begin
      if (!tenants[list.tenants[index].tenant]) skip.push_back(window_of(list.tenants[index].tenant));
    end
    foreach (want_records[job_id]) begin
      cpl_t want = want_records[job_id];
      if (!tenants[tenant_of_job(job_id)]) continue;
      if (!got_records.exists(job_id)) begin
        check(0, $sformatf("%s: no completion for job %0h", case_name, job_id));
      end else begin
        cpl_t got = got_records[job_id];
        check(got == want, $sformatf("%s: job %0h completed %0d/%0h/%0d/%0d, expected %0d/%0h/%0d/%0d", case_name,
                                     job_id, got.status, got.field, got.layer, got.frame, want.status, want.field,
                                     want.layer, want.frame));
      end
    end
    foreach (got_records[job_id]) begin
      if (tenants[tenant_of_job(job_id)]) begin
        check(want_records.exists(job_id), $sformatf("%s: unexpected completion for job %0h", case_name, job_id));
      end
    end
    mismatches = compare_images(mem.image, expected_image, skip);
    check(mismatches == 0, $sformatf("%s: %0d bytes of memory differ from the reference model", case_name,
                                     mismatches));
    for (int tenant = 0; tenant < 16; tenant++) begin
      logic [31:0] value;
      if (!clean[tenant]) continue;
      lite.reg_read(tenant_reg(tenant, "ERR_STATUS"), value);
      check(value == 0, $sformatf("%s: ERR_STATUS of tenant %0d reads %h", case_name, tenant, value));
      lite.reg_read(tenant_reg(tenant, "DRING_HEAD"), value);
      check(value == 32'(tail[tenant]), $sformatf("%s: DRING_HEAD of tenant %0d reads %0d", case_name, tenant, value));
      check_counter(tenant, "ARRAY_CYCLES_LO", want_charge[tenant]);
      check_counter(tenant, "JOBS_LO", want_jobs[tenant]);
      check_counter(tenant, "ERRORS_LO", 0);
      check_counter(tenant, "DENIALS_LO", 0);
    end
    check_err_status(case_name);
    check(mem.protocol_errors == 0, "AXI4 protocol errors");
    check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
    check(irq_mon.errors == 0, "interrupt errors");
  endtask

  function automatic layer_t layer_of(int index, int layer_index);
    job_t job = model.read_job(list.jobs[index].desc);
    return model.read_layer(job.model_ptr + 64 + addr_t'(128 * layer_index));
  endfunction

  function automatic longint weight_bytes(layer_t layer);
    return model.weight_span(layer.gate_fmt, layer.cells * model.gates(layer), layer.k_x + layer.k_h);
  endfunction

  // Bytes of frame 0 of a job's last-layer output that differ between two images, over a stream mask
  function automatic int frame_zero_differences(int index, bnp_mem_image first, bnp_mem_image second,
                                                longint unsigned streams);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = layer_of(index, 0);
    int count = 0;
    for (int column = 0; column < model.output_width(layer); column++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        addr_t addr = job.output_ptr + addr_t'(64 * column + stream);
        if (streams[stream] && first.get_byte(addr) != second.get_byte(addr)) count++;
      end
    end
    return count;
  endfunction

  // The model's run of one job on a copy of an image, with the reset mask optionally replaced
  function automatic bnp_mem_image predict(int index, bnp_mem_image from, bit replace_mask, longint unsigned mask);
    bnp_mem_image copy = from.copy();
    bnp_ref_model scratch = new(LANES, STREAMS, copy);
    if (replace_mask) copy.write_le(list.jobs[index].desc + 16, 8, mask);
    void'(scratch.run_job(list.jobs[index].desc));
    return copy;
  endfunction

  // Bytes in [first, last) that differ between the memory and an image
  function automatic int span_differences(addr_t first, addr_t last, bnp_mem_image want);
    int count = 0;
    for (addr_t addr = first; addr < last; addr++) if (mem.image.get_byte(addr) != want.get_byte(addr)) count++;
    return count;
  endfunction

