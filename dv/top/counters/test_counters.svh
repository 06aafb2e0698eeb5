// Byte counters against the bursts on the bus, with a job that fails validation, an aborted job,
// ring indices written with high bits, a completion ring too small to fetch and a tenant reset,
// pnr build
if (1) begin : counters
  localparam int MAIN = 5;
  localparam int SECOND = 8;
  localparam int GATED = 11;
  localparam longint LIMIT = 400_000;
  localparam longint GATED_WAIT = 20_000;

  typedef struct {
    bit write;
    int tenant;
    addr_t first;
    addr_t last;
    longint cycle;
  } burst_t;

  typedef struct {
    bit write;
    int tenant;
    longint cycle;
  } rise_t;

  longint read_bytes[16];
  longint write_bytes[16];
  burst_t bursts[$];
  rise_t address_rises[$];
  longint response_rises[$];
  logic read_shown = 0;
  logic read_taken = 0;
  logic write_shown = 0;
  logic write_taken = 0;
  logic response_shown = 0;

  initial begin
    foreach (read_bytes[tenant]) begin
      read_bytes[tenant] = 0;
      write_bytes[tenant] = 0;
    end
  end

  // Bytes of every burst issued on the master, by the tenant whose space it lies in
  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready) begin
      automatic burst_t entry;
      entry.write = 0;
      entry.tenant = tenant_of(addr_t'(m_axi_araddr));
      entry.first = addr_t'(m_axi_araddr);
      entry.last = entry.first + 64 * (addr_t'(m_axi_arlen) + 1);
      entry.cycle = cycle;
      bursts.push_back(entry);
      if (entry.tenant >= 0) read_bytes[entry.tenant] += longint'(entry.last - entry.first);
    end
    if (axi_rst_n && m_axi_awvalid && m_axi_awready) begin
      automatic burst_t entry;
      entry.write = 1;
      entry.tenant = tenant_of(addr_t'(m_axi_awaddr));
      entry.first = addr_t'(m_axi_awaddr);
      entry.last = entry.first + 64 * (addr_t'(m_axi_awlen) + 1);
      entry.cycle = cycle;
      bursts.push_back(entry);
      if (entry.tenant >= 0) write_bytes[entry.tenant] += longint'(entry.last - entry.first);
    end
  end

  // Addresses as they are first presented, and the rises of the register slave's BVALID
  always @(posedge clk) begin
    if (m_axi_arvalid && (!read_shown || read_taken)) begin
      automatic rise_t entry;
      entry.write = 0;
      entry.tenant = tenant_of(addr_t'(m_axi_araddr));
      entry.cycle = cycle;
      address_rises.push_back(entry);
    end
    if (m_axi_awvalid && (!write_shown || write_taken)) begin
      automatic rise_t entry;
      entry.write = 1;
      entry.tenant = tenant_of(addr_t'(m_axi_awaddr));
      entry.cycle = cycle;
      address_rises.push_back(entry);
    end
    if (s_axil_bvalid && !response_shown) response_rises.push_back(cycle);
    read_shown <= m_axi_arvalid;
    read_taken <= m_axi_arvalid && m_axi_arready;
    write_shown <= m_axi_awvalid;
    write_taken <= m_axi_awvalid && m_axi_awready;
    response_shown <= s_axil_bvalid;
  end

  function automatic range_t record_span(int tenant);
    range_t span;
    int info = list.find_tenant(tenant);
    span.first = list.tenants[info].cring;
    span.last = (span.first + addr_t'(16 * list.tenants[info].cring_size) + 63) & ~addr_t'(63);
    return span;
  endfunction

  function automatic int bursts_of(int tenant, bit write, longint from);
    int count = 0;
    foreach (bursts[index]) if (bursts[index].tenant == tenant && bursts[index].write == write && bursts[index].cycle >= from) count++;
    return count;
  endfunction

  task automatic expect_bytes(int tenant);
    check_counter(tenant, "READ_BYTES_LO", read_bytes[tenant]);
    check_counter(tenant, "WRITE_BYTES_LO", write_bytes[tenant]);
    $display("tenant %0d: %0d bytes read and %0d written on the bus", tenant, read_bytes[tenant], write_bytes[tenant]);
  endtask

  task automatic test_counters();
    logic [31:0] value;
    logic [15:0] everyone;
    longint unsigned charged;
    longint unsigned charged_after;
    longint start;
    int index;
    int gated_info;
    cpl_t got;
    range_t records;
    longint response;
    longint still_set;
    int seen_before;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("counters");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    setup_tenant(list.tenants[list.find_tenant(MAIN)], 4);
    setup_tenant(list.tenants[list.find_tenant(SECOND)], 4);
    everyone = (16'h1 << MAIN) | (16'h1 << SECOND) | (16'h1 << GATED);
    irq_mon.allowed = everyone;

    // Clean jobs of two tenants at once, then the byte counters of each
    for (int slot = 0; slot < 3; slot++) begin
      expect_plain(job_index(MAIN, slot));
      expect_plain(job_index(SECOND, slot));
    end
    ring_doorbell(MAIN, 3);
    ring_doorbell(SECOND, 3);
    wait_records(6, everyone, LIMIT);
    expect_bytes(MAIN);
    expect_bytes(SECOND);

    // A job that fails validation writes nothing but its record and is charged nothing
    index = job_index(MAIN, 3);
    expect_plain(index);
    check(want_records[job_id_of(index)].status == ST_DESC && want_records[job_id_of(index)].field == 'h01,
          "reference model does not fail the job with a frame count of zero");
    lite.reg_read64(tenant_reg(MAIN, "ARRAY_CYCLES_LO"), charged);
    start = cycle;
    ring_doorbell(MAIN, 4);
    wait_record(job_id_of(index), 16'h1 << MAIN, LIMIT);
    records = record_span(MAIN);
    foreach (bursts[entry]) begin
      if (bursts[entry].tenant != MAIN || !bursts[entry].write || bursts[entry].cycle < start) continue;
      check(bursts[entry].first >= records.first && bursts[entry].last <= records.last,
            $sformatf("job that failed validation wrote %h to %h", bursts[entry].first, bursts[entry].last - 1));
    end
    check(bursts_of(MAIN, 1, start) == 1, $sformatf("%0d writes for one record", bursts_of(MAIN, 1, start)));
    check_counter(MAIN, "ARRAY_CYCLES_LO", longint'(charged));
    expect_tenant(MAIN, "ERR_STATUS", regs("ERR_JOB_ERROR"));
    lite.reg_write(tenant_reg(MAIN, "ERR_STATUS"), 32'h1F);

    // Ring indices with bits above 15 are taken modulo 2^16
    index = job_index(MAIN, 4);
    expect_plain(index);
    tail[MAIN] = 5;
    lite.reg_write(tenant_reg(MAIN, "DRING_TAIL"), 32'h0001_0000 | 32'd5);
    expect_tenant(MAIN, "DRING_TAIL", 5);
    expect_tenant(MAIN, "ERR_STATUS", 0);
    poll_register(tenant_reg(MAIN, "CRING_PROD"), 32'hFFFF, 5, LIMIT, "producer after a doorbell with bit 16 set");
    got = record_at(MAIN, 4);
    check(!got_records.exists(got.job_id), $sformatf("second record for job %0h", got.job_id));
    got_records[got.job_id] = got;
    lite.reg_write(tenant_reg(MAIN, "CRING_CONS"), 32'hA5A5_0000 | 32'd5);
    expect_tenant(MAIN, "CRING_CONS", 5);
    expect_tenant(MAIN, "ERR_STATUS", 0);
    consumed[MAIN] = 5;
    lite.reg_write(tenant_reg(MAIN, "INT_STATUS"), regs("INT_CPL") | regs("INT_ERR"));

    // An aborted job sets JOB_ERROR and counts in ERRORS
    index = job_index(MAIN, 5);
    lite.reg_read64(tenant_reg(MAIN, "ARRAY_CYCLES_LO"), charged);
    ring_doorbell(MAIN, 6);
    start = cycle;
    do begin
      lite.reg_read64(tenant_reg(MAIN, "ARRAY_CYCLES_LO"), charged_after);
      if (cycle - start > LIMIT) $fatal(1, "the job to abort was never dispatched");
    end while (charged_after == charged);
    lite.reg_write(regs("ABORT"), 32'h1 << MAIN);
    poll_register(regs("HALTED"), 32'h1 << MAIN, 32'h1 << MAIN, LIMIT, "HALTED");
    expect_tenant(MAIN, "CRING_PROD", 6);
    got = record_at(MAIN, 5);
    check(got.job_id == job_id_of(index) && got.status == ST_ABORTED && got.field == 0 && got.layer == 0 &&
              got.frame == 0, $sformatf("aborted job completed %0h %0d/%0h/%0d/%0d", got.job_id, got.status, got.field,
                                        got.layer, got.frame));
    expect_tenant(MAIN, "ERR_STATUS", regs("ERR_JOB_ERROR"));
    read_tenant(MAIN, "INT_STATUS", value);
    check(value[1] == 1'b1, $sformatf("INT_STATUS reads %h after an aborted job", value));
    check_counter(MAIN, "ERRORS_LO", 2);
    take_records(MAIN);
    want_records[got.job_id] = got;
    want_jobs[MAIN]++;
    forget_job(index);
    lite.reg_write(regs("ABORT"), 0);
    lite.reg_write(tenant_reg(MAIN, "ERR_STATUS"), 32'h1F);

    // A completion ring of fewer than two entries fetches nothing
    gated_info = list.find_tenant(GATED);
    setup_tenant(list.tenants[gated_info], 4);
    expect_plain(job_index(GATED, 0));
    for (int size = 0; size < 2; size++) begin
      lite.reg_write(tenant_reg(GATED, "CRING_SIZE"), 32'(size));
      start = cycle;
      if (size == 0) ring_doorbell(GATED, 1);
      expect_tenant(GATED, "ERR_STATUS", 0);
      expect_tenant(GATED, "DRING_TAIL", 1);
      wait_cycles(GATED_WAIT);
      expect_tenant(GATED, "DRING_HEAD", 0);
      check(bursts_of(GATED, 0, start) == 0 && bursts_of(GATED, 1, start) == 0,
            $sformatf("tenant %0d issued a burst with CRING_SIZE %0d", GATED, size));
    end
    lite.reg_write(tenant_reg(GATED, "CRING_SIZE"), 32'(list.tenants[gated_info].cring_size));
    wait_record(job_id_of(job_index(GATED, 0)), 16'h1 << GATED, LIMIT);

    // A tenant reset with bursts in flight. No address of the tenant rises from the RESET
    // write's response until IN_RESET clears, and what the block answers itself is not counted.
    index = job_index(SECOND, 3);
    lite.reg_read64(tenant_reg(SECOND, "ARRAY_CYCLES_LO"), charged);
    ring_doorbell(SECOND, 4);
    start = cycle;
    do begin
      lite.reg_read64(tenant_reg(SECOND, "ARRAY_CYCLES_LO"), charged_after);
      if (cycle - start > LIMIT) $fatal(1, "the job to reset was never dispatched");
    end while (charged_after == charged);
    mem.latency_min = 1000;
    mem.latency_max = 1500;
    wait_cycles(300);
    start = cycle;
    while (bursts_open(SECOND) == 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "tenant %0d never had a burst in flight", SECOND);
    end
    lite.reg_write(regs("RESET"), 32'h1 << SECOND);
    response = -1;
    foreach (response_rises[rise]) begin
      if (response_rises[rise] >= lite.last_write_cycle) begin
        response = response_rises[rise];
        break;
      end
    end
    check(response >= 0, "no response seen for the RESET write");
    still_set = -1;
    do begin
      longint read_start = cycle;
      lite.reg_read(regs("IN_RESET"), value);
      if (value[SECOND]) still_set = read_start;
      if (cycle - start > LIMIT) $fatal(1, "IN_RESET never cleared");
    end while (value[SECOND]);
    mem.latency_min = 1;
    mem.latency_max = 200;
    check(still_set > response, "IN_RESET cleared before it could be read");
    seen_before = 0;
    foreach (address_rises[rise]) if (address_rises[rise].tenant == SECOND && address_rises[rise].cycle < response) seen_before++;
    check(seen_before > 0, $sformatf("no address of tenant %0d seen before its reset", SECOND));
    foreach (address_rises[rise]) begin
      check(!(address_rises[rise].tenant == SECOND && address_rises[rise].cycle >= response &&
              address_rises[rise].cycle <= still_set),
            $sformatf("%s address of tenant %0d presented at %0d, during its reset (%0d to %0d)",
                      address_rises[rise].write ? "write" : "read", SECOND, address_rises[rise].cycle, response,
                      still_set));
    end
    $display("tenant %0d reset: response at %0d, IN_RESET still set at %0d", SECOND, response, still_set);
    forget_job(index);
    tail[SECOND] = 0;
    consumed[SECOND] = 0;
    check_counter(SECOND, "JOBS_LO", 3);

    // Every counter once all is quiet
    wait_cycles(100);
    expect_bytes(MAIN);
    expect_bytes(SECOND);
    expect_bytes(GATED);
    check_counter(MAIN, "JOBS_LO", 6);
    check_counter(MAIN, "ERRORS_LO", 2);
    check_counter(MAIN, "DENIALS_LO", 0);
    check_counter(SECOND, "JOBS_LO", 3);
    check_counter(SECOND, "ERRORS_LO", 0);
    check_counter(SECOND, "DENIALS_LO", 0);
    check_outcome(16'h1 << GATED);
    finish("counters");
  endtask
end
