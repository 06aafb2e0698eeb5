// Windows split by region and direction, with one permission taken away per job, pnr build
if (1) begin : window_perms
  localparam int TENANT = 2;
  localparam longint LIMIT = 200_000;
  localparam int NONE = 0;
  localparam int READ = 1;
  localparam int WRITE = 2;
  localparam int BOTH = 3;

  // Windows by region: descriptor ring, completion ring, model and inputs, outputs and state
  localparam int RING = 0;
  localparam int RECORDS = 1;
  localparam int SOURCES = 2;
  localparam int DATA = 3;

  typedef struct {
    bit write;
    addr_t first;
    addr_t last;
    longint cycle;
  } burst_t;

  typedef enum {
    RUNS,
    DENIED,
    RECORD_DENIED,
    DESC_DENIED
  } outcome_t;

  burst_t bursts[$];
  range_t spans[4];
  string span_names[4] = '{"descriptor ring", "completion ring", "model and inputs", "outputs and state"};

  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready) begin
      automatic burst_t entry;
      entry.write = 0;
      entry.first = addr_t'(m_axi_araddr);
      entry.last = entry.first + 64 * (addr_t'(m_axi_arlen) + 1);
      entry.cycle = cycle;
      bursts.push_back(entry);
    end
    if (axi_rst_n && m_axi_awvalid && m_axi_awready) begin
      automatic burst_t entry;
      entry.write = 1;
      entry.first = addr_t'(m_axi_awaddr);
      entry.last = entry.first + 64 * (addr_t'(m_axi_awlen) + 1);
      entry.cycle = cycle;
      bursts.push_back(entry);
    end
  end

  function automatic int bursts_into(bit write, range_t span, longint from);
    int count = 0;
    foreach (bursts[index]) begin
      if (bursts[index].cycle < from || bursts[index].write != write) continue;
      if (bursts[index].first < span.last && bursts[index].last > span.first) count++;
    end
    return count;
  endfunction

  task automatic set_window(int window, int permission);
    addr_t last = spans[window].last - 1;
    logic [31:0] enables = 0;
    if (permission & READ) enables |= regs("WIN_READ_EN");
    if (permission & WRITE) enables |= regs("WIN_WRITE_EN");
    lite.reg_write(regs("WIN_BASE_LO", TENANT, window), 32'(spans[window].first) & 32'hFFFF_FFC0);
    lite.reg_write(regs("WIN_BASE_HI", TENANT, window), 32'(spans[window].first >> 32) & 32'hFF);
    lite.reg_write(regs("WIN_LIMIT_LO", TENANT, window), 32'(last) & 32'hFFFF_FFC0);
    lite.reg_write(regs("WIN_LIMIT_HI", TENANT, window), (32'(last >> 32) & 32'hFF) | enables);
  endtask

  function automatic cpl_t record_at(addr_t addr);
    cpl_t record;
    record.job_id = int'(mem.image.read_le(addr, 4));
    record.status = int'(mem.image.read_le(addr + 4, 1));
    record.field = int'(mem.image.read_le(addr + 5, 1));
    record.layer = int'(mem.image.read_le(addr + 6, 1));
    record.frame = int'(mem.image.read_le(addr + 7, 1));
    return record;
  endfunction

  // One job under the given permissions; the outcome says what the specification expects
  task automatic run_slot(int slot, int permissions[4], outcome_t outcome, int closed, string what);
    int info = list.find_tenant(TENANT);
    int index = job_index(TENANT, slot);
    addr_t slot_addr = list.tenants[info].cring + addr_t'(16 * slot);
    longint unsigned denials_before;
    longint unsigned denials_after;
    longint unsigned errors_before;
    longint unsigned errors_after;
    logic [31:0] err_status;
    logic [31:0] int_status;
    longint start;
    cpl_t want;
    cpl_t got;

    foreach (permissions[window]) set_window(window, permissions[window]);
    lite.reg_read64(tenant_reg(TENANT, "DENIALS_LO"), denials_before);
    lite.reg_read64(tenant_reg(TENANT, "ERRORS_LO"), errors_before);

    want.job_id = outcome == DESC_DENIED ? 0 : job_id_of(index);
    want.status = ST_WINDOW;
    want.field = 0;
    want.layer = 0;
    want.frame = 0;
    if (outcome == RUNS || outcome == RECORD_DENIED) begin
      want = model.run_job(list.jobs[index].desc);
      check(want.status == ST_OK, $sformatf("%s: reference model ends the job with status %0d", what, want.status));
    end

    start = cycle;
    ring_doorbell(TENANT, slot + 1);
    poll_register(tenant_reg(TENANT, "CRING_PROD"), 32'hFFFF, 32'(slot + 1), LIMIT, what);
    wait_cycles(8);
    lite.reg_read64(tenant_reg(TENANT, "DENIALS_LO"), denials_after);
    lite.reg_read64(tenant_reg(TENANT, "ERRORS_LO"), errors_after);
    read_tenant(TENANT, "ERR_STATUS", err_status);
    read_tenant(TENANT, "INT_STATUS", int_status);
    if (outcome == RECORD_DENIED) expect_err_status(TENANT, regs("ERR_CPL_WRITE"));
    if (outcome == DENIED || outcome == DESC_DENIED) expect_err_status(TENANT, regs("ERR_JOB_ERROR"));

    if (outcome == RECORD_DENIED) begin
      check(mem.image.read_le(slot_addr, 8) == expected_image.read_le(slot_addr, 8) &&
                mem.image.read_le(slot_addr + 8, 8) == expected_image.read_le(slot_addr + 8, 8),
            $sformatf("%s: the denied record reached memory", what));
      check(err_status == regs("ERR_CPL_WRITE"), $sformatf("%s: ERR_STATUS reads %h", what, err_status));
      check(int_status[1] == 1'b1, $sformatf("%s: INT_STATUS reads %h", what, int_status));
      check(denials_after - denials_before == 1, $sformatf("%s: DENIALS rose by %0d for one record", what,
                                                           denials_after - denials_before));
      check(errors_after == errors_before, $sformatf("%s: ERRORS rose by %0d", what, errors_after - errors_before));
    end else begin
      got = record_at(slot_addr);
      check(got == want, $sformatf("%s: record %0h %0d/%0h/%0d/%0d, expected %0h %0d/%0h/%0d/%0d", what, got.job_id,
                                   got.status, got.field, got.layer, got.frame, want.job_id, want.status, want.field,
                                   want.layer, want.frame));
      check(mem.image.read_le(slot_addr + 8, 8) == 0, $sformatf("%s: reserved bytes of the record", what));
    end
    if (outcome == RUNS) begin
      foreach (spans[window]) begin
        if (window != RECORDS) check(bursts_into(0, spans[window], start) > 0, $sformatf("%s: no read seen in the %s", what,
                                                                                        span_names[window]));
      end
      check(bursts_into(1, spans[RECORDS], start) == 1 && bursts_into(1, spans[DATA], start) > 0,
            $sformatf("%s: writes missing from the monitor", what));
      check(err_status == 0, $sformatf("%s: ERR_STATUS reads %h", what, err_status));
      check(denials_after == denials_before, $sformatf("%s: DENIALS rose by %0d", what, denials_after - denials_before));
      check(errors_after == errors_before, $sformatf("%s: ERRORS rose by %0d", what, errors_after - errors_before));
    end
    if (outcome == DENIED || outcome == DESC_DENIED) begin
      check(err_status == regs("ERR_JOB_ERROR"), $sformatf("%s: ERR_STATUS reads %h", what, err_status));
      check(int_status[1] == 1'b1, $sformatf("%s: INT_STATUS reads %h", what, int_status));
      check(denials_after > denials_before, $sformatf("%s: no denial counted", what));
      check(errors_after == errors_before + 1, $sformatf("%s: ERRORS rose by %0d", what, errors_after - errors_before));
    end

    // A denied burst never reaches the bus
    if (closed >= 0) begin
      if (!(permissions[closed] & READ)) begin
        check(bursts_into(0, spans[closed], start) == 0, $sformatf("%s: read burst into the %s with reads off", what,
                                                                   span_names[closed]));
      end
      if (!(permissions[closed] & WRITE)) begin
        check(bursts_into(1, spans[closed], start) == 0, $sformatf("%s: write burst into the %s with writes off",
                                                                   what, span_names[closed]));
      end
    end
    if (outcome == DESC_DENIED || closed == SOURCES) begin
      check(bursts_into(1, spans[DATA], start) == 0, $sformatf("%s: a job that never ran wrote its regions", what));
    end
    $display("%s: record %s, DENIALS +%0d, ERR_STATUS %h", what, outcome == RECORD_DENIED ? "denied" : "written",
             denials_after - denials_before, err_status);

    consumed[TENANT] = slot + 1;
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), 32'(slot + 1));
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'h1F);
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));
  endtask

  task automatic test_window_perms();
    int info;
    int mismatches;
    addr_t first_output;
    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("window_perms");
    mem.latency_min = 1;
    mem.latency_max = 150;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(TENANT);
    setup_tenant(list.tenants[info]);
    irq_mon.allowed = 16'h1 << TENANT;

    // Four windows over the tenant's regions, which the case lays out in this order
    first_output = list.tenants[info].window_limit;
    foreach (list.jobs[index]) begin
      job_t job = model.read_job(list.jobs[index].desc);
      if (job.output_ptr < first_output) first_output = job.output_ptr;
      check(job.input_ptr < job.output_ptr && job.model_ptr < job.input_ptr, "case regions out of order");
    end
    spans[RING].first = list.tenants[info].dring;
    spans[RING].last = spans[RING].first + addr_t'(64 * list.tenants[info].dring_size);
    spans[RECORDS].first = list.tenants[info].cring;
    spans[RECORDS].last = (spans[RECORDS].first + addr_t'(16 * list.tenants[info].cring_size) + 63) & ~addr_t'(63);
    spans[SOURCES].first = spans[RECORDS].last;
    spans[SOURCES].last = first_output;
    spans[DATA].first = first_output;
    spans[DATA].last = list.tenants[info].window_limit + 1;
    check(spans[RING].last <= spans[RECORDS].first, "descriptor ring overlaps the completion ring");
    foreach (spans[window]) begin
      $display("window %0d (%s): %h to %h", window, span_names[window], spans[window].first, spans[window].last - 1);
    end

    run_slot(0, '{READ, WRITE, READ, BOTH}, RUNS, -1, "all regions open");
    run_slot(1, '{READ, WRITE, READ, READ}, DENIED, DATA, "outputs and state read-only");
    forget_job(job_index(TENANT, 1));
    run_slot(2, '{READ, WRITE, READ, WRITE}, DENIED, DATA, "outputs and state write-only");
    forget_job(job_index(TENANT, 2));
    run_slot(3, '{READ, READ, READ, BOTH}, RECORD_DENIED, RECORDS, "completion ring read-only");
    run_slot(4, '{WRITE, WRITE, READ, BOTH}, DESC_DENIED, RING, "descriptor ring write-only");
    run_slot(5, '{READ, WRITE, WRITE, BOTH}, DENIED, SOURCES, "model and inputs write-only");
    run_slot(6, '{READ, WRITE, READ, BOTH}, RUNS, -1, "all regions open again");

    // Outputs of the jobs that ran, and untouched regions of the jobs that were never run
    mismatches = compare_images(mem.image, expected_image, skip_ranges);
    check(mismatches == 0, $sformatf("%0d bytes of memory differ from the reference model", mismatches));
    check(mem.protocol_errors == 0, "AXI4 protocol errors");
    check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
    check(irq_mon.errors == 0, "interrupt errors");
    finish("window_perms");
  endtask
end
