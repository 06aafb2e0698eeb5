// Tenant reset on a three-entry completion ring with every entry reserved, pnr build
if (1) begin : reset_reservations
  localparam int SUBJECT = 4;
  localparam int RING = 3;
  localparam longint LIMIT = 400_000;
  localparam longint FETCH_LIMIT = 20_000;
  localparam int SETTLE = 5_000;

  // Descriptor read of one ring entry presented on the master
  addr_t watched_desc = '0;
  bit desc_watch = 0;
  bit desc_presented = 0;

  always @(posedge clk) begin
    if (desc_watch && m_axi_arvalid && addr_t'(m_axi_araddr) == watched_desc) desc_presented <= 1;
  end

  function automatic addr_t ring_entry(int slot);
    return list.tenants[list.find_tenant(SUBJECT)].dring + addr_t'(64 * slot);
  endfunction

  // Polls DRING_HEAD until it reads the given index, and says whether it did
  task automatic await_head(int want, longint limit, output bit reached);
    logic [31:0] value;
    longint start = cycle;
    reached = 0;
    do begin
      read_tenant(SUBJECT, "DRING_HEAD", value);
      if (value == 32'(want)) reached = 1;
    end while (!reached && cycle - start < limit);
  endtask

  // Holds every write response of the subject, so no job of it can end
  task automatic hold_subject();
    int info = list.find_tenant(SUBJECT);
    mem.hold_first = list.tenants[info].window_base;
    mem.hold_last = list.tenants[info].window_limit;
    mem.hold_writes = 1;
  endtask

  // Tenant reset with the held responses let go once the reset has been answered
  task automatic reset_subject(string what);
    logic [31:0] value;
    longint start;
    int info = list.find_tenant(SUBJECT);
    lite.reg_write(regs("RESET"), 32'h1 << SUBJECT);

    // The held responses keep the tenant in reset, so these writes must change nothing
    expect_slverr_write(tenant_reg(SUBJECT, "CRING_SIZE"), RING + 4, what);
    expect_slverr_write(tenant_reg(SUBJECT, "DRING_BASE_LO"), 32'h0000_1000, what);
    mem.ar_closed = 0;
    wait_cycles(200);
    mem.hold_writes = 0;
    start = cycle;
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - start > LIMIT) $fatal(1, "%s: IN_RESET never cleared", what);
    end while (value[SUBJECT]);
    check(bursts_open(SUBJECT) == 0, $sformatf("%s: IN_RESET cleared with bursts open", what));
    expect_tenant(SUBJECT, "DRING_HEAD", 0);
    expect_tenant(SUBJECT, "DRING_TAIL", 0);
    expect_tenant(SUBJECT, "CRING_PROD", 0);
    expect_tenant(SUBJECT, "CRING_CONS", 0);
    expect_tenant(SUBJECT, "CRING_SIZE", RING);
    expect_tenant(SUBJECT, "DRING_BASE_LO", 32'(list.tenants[info].dring) & 32'hFFFF_FFC0);
    tail[SUBJECT] = 0;
    consumed[SUBJECT] = 0;
    lite.reg_write(tenant_reg(SUBJECT, "INT_ENABLE"), regs("INT_CPL") | regs("INT_ERR"));
  endtask

  // Two new jobs at ring entries 0 and 1 must both be taken with their responses held, which
  // a reservation left over from the reset would prevent. Then both run bit-exact.
  task automatic two_after_reset(int first_job, string what);
    bit reached;
    logic [31:0] value;
    place_descriptor(first_job, SUBJECT, 0);
    place_descriptor(first_job + 1, SUBJECT, 1);
    expect_plain(first_job);
    expect_plain(first_job + 1);
    hold_subject();
    ring_doorbell(SUBJECT, 2);
    await_head(2, FETCH_LIMIT, reached);
    read_tenant(SUBJECT, "DRING_HEAD", value);
    check(reached, $sformatf("%s: DRING_HEAD reads %0d after the reset, so the ring of %0d entries has only %0d free",
                             what, value, RING, value));
    mem.hold_writes = 0;
    collect_tenant(SUBJECT, 2, LIMIT);
    $display("%s: two jobs taken at once after the reset", what);
  endtask

  task automatic test_reset_reservations();
    int info;
    bit reached;
    logic [31:0] value;
    longint start;

    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("cpl_ring_full");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(SUBJECT);
    list.tenants[info].cring_size = RING;
    setup_tenant(list.tenants[info], 4);
    irq_mon.allowed = 16'h1 << SUBJECT;

    // Two jobs take both free entries of the ring, and a third waits
    hold_subject();
    ring_doorbell(SUBJECT, 4);
    await_head(2, FETCH_LIMIT, reached);
    check(reached, "two jobs in slots: DRING_HEAD never reached 2");
    wait_cycles(SETTLE);
    expect_tenant(SUBJECT, "DRING_HEAD", 2);
    reset_subject("two jobs in slots");
    forget_job(job_index(SUBJECT, 0));
    forget_job(job_index(SUBJECT, 1));
    two_after_reset(job_index(SUBJECT, 2), "two jobs in slots");

    // One job in a slot and the next one's descriptor read on the bus
    hold_subject();
    place_descriptor(job_index(SUBJECT, 4), SUBJECT, 2);
    ring_doorbell(SUBJECT, 3);
    await_head(3, FETCH_LIMIT, reached);
    check(reached, "job and fetch: the job was never fetched");
    start = cycle;
    while (writes_open[SUBJECT] == 0 || reads_open[SUBJECT] != 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "job and fetch: the job never settled on its held writes");
    end
    mem.ar_closed = 1;
    watched_desc = ring_entry(3);
    desc_watch = 1;
    place_descriptor(job_index(SUBJECT, 5), SUBJECT, 3);
    ring_doorbell(SUBJECT, 4);
    start = cycle;
    while (!desc_presented) begin
      @(negedge clk);
      if (cycle - start > FETCH_LIMIT) $fatal(1, "job and fetch: the descriptor read was never presented");
    end
    desc_watch = 0;
    reset_subject("job and fetch");
    forget_job(job_index(SUBJECT, 4));
    two_after_reset(job_index(SUBJECT, 6), "job and fetch");

    // The job whose descriptor was read during the reset never ran, so its regions stay in the
    // image comparison
    check_outcome(16'h0);
    check_counter(SUBJECT, "ERRORS_LO", 0);
    check_counter(SUBJECT, "DENIALS_LO", 0);
    check_counter(SUBJECT, "JOBS_LO", 4);
    lite.reg_read(tenant_reg(SUBJECT, "ERR_STATUS"), value);
    check(value == 0, $sformatf("ERR_STATUS reads %h", value));
    finish("reset_reservations");
  endtask
end
