// Descriptor rings of size 0 and 1 are off: doorbells and fetches, pnr build
if (1) begin : ring_off
  localparam int TENANT = 1;
  localparam int JOBS = 6;
  localparam longint QUIET_WAIT = 3000;
  localparam int STATUS_READS = 40;
  localparam longint IDLE_LIMIT = 20_000;

  longint tenant_reads = 0;

  always @(posedge clk) begin
    if (axi_rst_n && m_axi_arvalid && m_axi_arready && tenant_of(addr_t'(m_axi_araddr)) == TENANT) tenant_reads++;
  end

  // A doorbell that must be dropped with DB_RANGE, raising ERR and the interrupt
  task automatic dropped_doorbell(int value, ref longint errors_count, input string what);
    logic [31:0] status;
    lite.reg_write(tenant_reg(TENANT, "DRING_TAIL"), 32'(value));
    expect_err_status(TENANT, regs("ERR_DB_RANGE"));
    errors_count++;
    expect_tenant(TENANT, "DRING_TAIL", 0);
    expect_tenant(TENANT, "ERR_STATUS", regs("ERR_DB_RANGE"));
    read_tenant(TENANT, "INT_STATUS", status);
    check(status[1] == 1'b1, $sformatf("%s: INT_STATUS reads %h", what, status));
    wait_cycles(4);
    check(irq[TENANT] === 1'b1, $sformatf("%s: irq low", what));
    check_counter(TENANT, "ERRORS_LO", errors_count);
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), regs("ERR_DB_RANGE"));
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), regs("INT_ERR"));
    $display("%s: dropped with DB_RANGE", what);
  endtask

  task automatic test_ring_off();
    int info;
    int size;
    longint errors_count = 0;
    longint reads_before;
    logic [31:0] value;
    int busy_reads = 0;

    watchdog_limit = 1_000_000;
    settings_from_plusargs();
    load_case("doorbell_regs");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(TENANT);
    size = list.tenants[info].dring_size;
    check(size > JOBS, $sformatf("ring of %0d entries for %0d jobs", size, JOBS));
    setup_tenant(list.tenants[info]);
    irq_mon.allowed = 16'h1 << TENANT;
    reads_before = tenant_reads;

    // One entry: only a doorbell of 0 is in range, and it posts nothing
    lite.reg_write(tenant_reg(TENANT, "DRING_SIZE"), 1);
    dropped_doorbell(1, errors_count, "size 1, doorbell 1");
    ring_doorbell(TENANT, 0);
    expect_tenant(TENANT, "ERR_STATUS", 0);
    check_counter(TENANT, "ERRORS_LO", errors_count);

    // No entries: every doorbell is out of range
    lite.reg_write(tenant_reg(TENANT, "DRING_SIZE"), 0);
    dropped_doorbell(0, errors_count, "size 0, doorbell 0");
    dropped_doorbell(JOBS, errors_count, "size 0, doorbell 6");

    // Nothing is fetched while the ring is off
    wait_cycles(QUIET_WAIT);
    check(tenant_reads == reads_before, $sformatf("%0d reads of the tenant with its ring off",
                                                  tenant_reads - reads_before));
    expect_tenant(TENANT, "DRING_HEAD", 0);
    expect_tenant(TENANT, "CRING_PROD", 0);
    check_counter(TENANT, "JOBS_LO", 0);

    // The ring back at its size runs every job
    lite.reg_write(tenant_reg(TENANT, "DRING_SIZE"), 32'(size));
    for (int slot = 0; slot < JOBS; slot++) expect_plain(job_index(TENANT, slot));
    ring_doorbell(TENANT, JOBS);

    // STATUS.IDLE clears while the jobs are fetched and run, and the bench checks every IDLE
    // read against the master's traffic
    for (int read = 0; read < STATUS_READS; read++) begin
      lite.reg_read(regs("STATUS"), value);
      if ((value & regs("STATUS_IDLE")) == 0) busy_reads++;
    end
    check(busy_reads > 0, $sformatf("STATUS read IDLE %0d times after the doorbell", STATUS_READS));
    $display("STATUS read busy %0d of %0d times after the doorbell", busy_reads, STATUS_READS);
    collect_tenant(TENANT, JOBS, 400_000);
    poll_register(regs("STATUS"), regs("STATUS_IDLE"), regs("STATUS_IDLE"), IDLE_LIMIT, "STATUS.IDLE after the jobs");
    expect_tenant(TENANT, "DRING_HEAD", JOBS);
    check_counter(TENANT, "JOBS_LO", JOBS);
    check_counter(TENANT, "ERRORS_LO", errors_count);
    check_counter(TENANT, "DENIALS_LO", 0);
    check_counter(TENANT, "ARRAY_CYCLES_LO", want_charge[TENANT]);
    check_outcome('0);
    finish("ring_off");
  endtask
end
