// Memory-side reset alone in mid-traffic, with a job cut in its fetch and one posted during it, pnr build
if (1) begin : memory_reset
  localparam int HOLD = 4_000;
  localparam int ANSWER_CYCLES = 2_048;
  localparam int LATE = 12;
  localparam logic [31:0] QUANTUM_WRITTEN = 32'd5_000;
  localparam int NEWCOMER = 12;
  localparam longint FETCH_LIMIT = 20_000;

  // Master ports at every edge where axi_rst_n is sampled low, and the first edges after release
  logic previous_axi_rst_n = 0;
  bit armed = 0;
  longint release_edge = -1;
  longint master_faults = 0;
  logic [4:0] after_release[2];
  int running[2] = '{4, 9};

  // Write requests of the state and completion clients, paired with their last data beats in
  // order, counting those whose request and data were both taken while axi_rst_n was low
  bit request_in_reset[2][$];
  bit last_in_reset[2][$];
  int writes_with_data[2] = '{0, 0};

  // Descriptor read of the newcomer's first ring slot, seen at the fetcher's DMA port
  addr_t cut_desc = '0;
  bit cut_desc_watch = 0;
  bit cut_desc_taken = 0;

  always @(posedge clk) begin
    if (cut_desc_watch && dut.desc_rd.req_valid && dut.desc_rd.req_ready &&
        int'(dut.desc_rd.req.tenant) == NEWCOMER && addr_t'(dut.desc_rd.req.addr) == cut_desc) begin
      cut_desc_taken <= 1;
    end
  end

  always @(posedge clk) begin
    automatic bit [1:0] request_taken = {dut.cpl_wr.req_valid && dut.cpl_wr.req_ready,
                                         dut.st_wr.req_valid && dut.st_wr.req_ready};
    automatic bit [1:0] last_taken = {dut.cpl_wr.data_valid && dut.cpl_wr.data_ready && dut.cpl_wr.data_last,
                                      dut.st_wr.data_valid && dut.st_wr.data_ready && dut.st_wr.data_last};
    if (!rst_n) begin
      foreach (request_in_reset[client]) begin
        request_in_reset[client].delete();
        last_in_reset[client].delete();
      end
    end else begin
      foreach (request_in_reset[client]) begin
        if (request_taken[client]) request_in_reset[client].push_back(!axi_rst_n);
        if (last_taken[client]) last_in_reset[client].push_back(!axi_rst_n);
        while (request_in_reset[client].size() != 0 && last_in_reset[client].size() != 0) begin
          automatic bit request_new = request_in_reset[client].pop_front();
          automatic bit data_new = last_in_reset[client].pop_front();
          if (request_new && data_new) writes_with_data[client]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    previous_axi_rst_n <= axi_rst_n;
    if (armed && !axi_rst_n && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready)) begin
      master_faults++;
      if (master_faults <= 5) check(0, $sformatf("AXI4 valid or ready high at cycle %0d with axi_rst_n low", cycle));
    end
    if (armed && axi_rst_n && !previous_axi_rst_n) release_edge = cycle;
    if (armed && release_edge >= 0 && cycle - release_edge < 2) begin
      after_release[cycle-release_edge] = {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready};
    end
  end

  task automatic test_memory_reset();
    logic [31:0] value;
    logic [1:0] resp;
    bit had_traffic[16];
    logic [15:0] everyone = '0;
    logic [15:0] clean = '0;
    longint start;
    longint first_edge;
    int newcomer_info;
    int newcomer_entry;
    cpl_t cut_want;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("memory_reset");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    armed = 1;
    check_identity();
    foreach (list.tenants[index]) begin
      setup_tenant(list.tenants[index]);
      everyone[list.tenants[index].tenant] = 1;
    end
    irq_mon.allowed = everyone;

    // The newcomer's job moves to ring slot 1, and slot 0 becomes the job cut in its fetch
    newcomer_info = list.find_tenant(NEWCOMER);
    newcomer_entry = job_index(NEWCOMER, 0);
    place_descriptor(newcomer_entry, NEWCOMER, 1);
    cut_desc = list.tenants[newcomer_info].dring;

    // Two long jobs, reset once both have bursts on the bus and no record is being written
    foreach (running[index]) ring_doorbell(running[index], 1);
    start = cycle;
    while (!(bursts_open(running[0]) > 0 && bursts_open(running[1]) > 0 && mem.writes_outstanding > 0 &&
             writes_waiting[COMPLETION_ID].size() == 0 && cycle - start > 20_000)) begin
      @(negedge clk);
      if (cycle - start > 1_000_000) $fatal(1, "never saw both tenants with bursts in flight");
    end

    // The newcomer's slot 0 is rung with ARREADY held low, so its descriptor read cannot be
    // answered before the first edge. The reset answers that read within 2,048 cycles, and the
    // job has no other request, so its error record is posted long before release and waits.
    mem.ar_closed = 1;
    cut_desc_watch = 1;
    ring_doorbell(NEWCOMER, 1);
    start = cycle;
    while (!cut_desc_taken) begin
      @(negedge clk);
      if (cycle - start > FETCH_LIMIT) $fatal(1, "descriptor read of tenant %0d never taken", NEWCOMER);
    end
    foreach (running[index]) begin
      had_traffic[running[index]] = bursts_open(running[index]) > 0;
      $display("tenant %0d: %0d reads and %0d writes in flight at the reset", running[index], reads_open[running[index]],
               writes_open[running[index]]);
    end
    axi_rst_n = 0;
    mem.ar_closed = 0;
    cut_desc_watch = 0;
    first_edge = cycle + 1;

    // Registers work throughout, and a doorbell after the answer window waits for release
    lite.read(17'(regs("ID")), value, resp);
    check(resp == 0 && value == regs("ID_VALUE"), $sformatf("ID during the memory-side reset: %h, response %0d", value,
                                                             resp));
    lite.write(17'(regs("QUANTUM")), QUANTUM_WRITTEN, resp);
    check(resp == 0, $sformatf("QUANTUM write during the memory-side reset answered %0d", resp));
    lite.reg_read(regs("QUANTUM"), value);
    check(value == QUANTUM_WRITTEN, $sformatf("QUANTUM reads %0d during the memory-side reset", value));
    wait_cycles(ANSWER_CYCLES + 200);
    ring_doorbell(NEWCOMER, 2);
    while (cycle < first_edge + HOLD) @(negedge clk);
    axi_rst_n = 1;
    wait_cycles(LATE);

    // Waiting requests go out in the first cycle after release. The descriptor read of slot 1
    // always waits, and so does the record of the job cut in its fetch. We still count the
    // writes at the client ports, because a record posted only after release would leave
    // nothing to check, and that must fail rather than pass.
    $display("ports at the release edge %b and one edge later %b (arvalid, awvalid, wvalid, rready, bready)",
             after_release[0], after_release[1]);
    check(after_release[0][1:0] == 2'b11, "RREADY or BREADY low at the release edge");
    check(after_release[1][4] == 1'b1, "no read presented in the first cycle after release");
    $display("writes with their data in during the reset: %0d state, %0d completion", writes_with_data[0],
             writes_with_data[1]);
    if (writes_with_data[0] + writes_with_data[1] > 0) begin
      check(after_release[1][3] == 1'b1,
            $sformatf("%0d writes had their data in during the reset and none was presented in the first cycle after release",
                      writes_with_data[0] + writes_with_data[1]));
    end else begin
      check(0, "no write had its data in during the reset, so AWVALID in the first cycle after release went unchecked");
    end

    // Every job ends; those with bursts in flight at the reset end with a bus error, and the
    // job whose descriptor could not be read has a record with job id zero
    wait_records(4, everyone, 2_000_000);
    expect_plain(newcomer_entry);
    cut_want.job_id = 0;
    cut_want.status = ST_BUS;
    cut_want.field = 0;
    cut_want.layer = 0;
    cut_want.frame = 0;
    want_records[0] = cut_want;
    want_jobs[NEWCOMER]++;
    foreach (running[index]) begin
      automatic int tenant = running[index];
      automatic int entry = job_index(tenant, 0);
      automatic int unsigned job_id = job_id_of(entry);
      automatic cpl_t got = got_records[job_id];
      automatic cpl_t want;
      automatic job_t job = model.read_job(list.jobs[entry].desc);
      automatic int layers = int'(expected_image.read_le(job.model_ptr + 8, 1));
      if (got.status == ST_OK && !had_traffic[tenant]) begin
        expect_plain(entry);
        clean[tenant] = 1;
        continue;
      end
      want.job_id = job_id;
      want.status = ST_BUS;
      want.field = 0;
      check(got.layer < layers && got.frame < job.frames,
            $sformatf("job %0h failed at layer %0d frame %0d, outside the job", job_id, got.layer, got.frame));
      want.layer = got.layer;
      want.frame = got.frame;
      want_records[job_id] = want;
      want_jobs[tenant]++;
      forget_job(entry);
      $display("tenant %0d: job %0h ended %0d/%0h at layer %0d frame %0d", tenant, job_id, got.status, got.field,
               got.layer, got.frame);
      read_tenant(tenant, "ERR_STATUS", value);
      check(value == regs("ERR_JOB_ERROR"), $sformatf("ERR_STATUS of tenant %0d reads %h", tenant, value));
      check_counter(tenant, "ERRORS_LO", 1);
      check_counter(tenant, "JOBS_LO", 1);
      check_counter(tenant, "DENIALS_LO", 0);
      check(irq_mon.rises[tenant] > 0, $sformatf("no interrupt of tenant %0d", tenant));
    end

    // The newcomer had one failed and one clean job
    read_tenant(NEWCOMER, "ERR_STATUS", value);
    check(value == regs("ERR_JOB_ERROR"), $sformatf("ERR_STATUS of tenant %0d reads %h", NEWCOMER, value));
    read_tenant(NEWCOMER, "DRING_HEAD", value);
    check(value == 32'(tail[NEWCOMER]), $sformatf("DRING_HEAD of tenant %0d reads %0d", NEWCOMER, value));
    check_counter(NEWCOMER, "ARRAY_CYCLES_LO", want_charge[NEWCOMER]);
    check_counter(NEWCOMER, "JOBS_LO", want_jobs[NEWCOMER]);
    check_counter(NEWCOMER, "ERRORS_LO", 1);
    check_counter(NEWCOMER, "DENIALS_LO", 0);
    check(irq_mon.rises[NEWCOMER] > 0, $sformatf("no interrupt of tenant %0d", NEWCOMER));
    check_outcome(clean);
    finish("memory_reset");
  endtask
end
