// Block reset and memory-side reset in mid-step of a step that both engines share, pnr build
if (1) begin : engine_resets
  localparam int BLOCK_CUT = 0;
  localparam int AFTER_BLOCK = 1;
  localparam int MEMORY_CUT = 2;
  localparam int AFTER_MEMORY = 3;
  localparam int HOLD = 12;
  localparam int MEMORY_HOLD = 3_000;
  localparam int ANSWER_CYCLES = 2_048;
  localparam int MID_STEP_GROUPS = 60;
  localparam int ENGINES_OFFSET = 'h034;
  localparam logic [31:0] QUANTUM_WRITTEN = 32'd12_345;
  localparam longint LIMIT = 1_500_000;

  // Groups each engine has taken since the count was cleared
  longint engine_groups[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.grp[0].valid && dut.grp[0].ready) engine_groups[0]++;
      if (dut.grp[1].valid && dut.grp[1].ready) engine_groups[1]++;
    end
  end

  // Release edges, the first register read after a block reset, the master's valids in the
  // first cycle after a memory-side reset, and descriptor reads taken during the memory-side reset
  logic previous_rst_n = 0;
  logic previous_axi_rst_n = 0;
  longint block_release = -1;
  longint memory_release = -1;
  longint first_read_edge = -1;
  longint first_aw_edge = -1;
  longint first_w_edge = -1;
  logic first_cycle_arvalid = 0;
  logic first_cycle_seen = 0;
  int reads_waiting = 0;

  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_axi_rst_n <= axi_rst_n;
    if (rst_n && !previous_rst_n) block_release = cycle;
    if (rst_n && block_release >= 0 && first_read_edge < 0 && s_axil_arvalid && s_axil_arready) begin
      first_read_edge = cycle;
    end
    if (rst_n && block_release >= 0 && first_aw_edge < 0 && s_axil_awvalid && s_axil_awready) first_aw_edge = cycle;
    if (rst_n && block_release >= 0 && first_w_edge < 0 && s_axil_wvalid && s_axil_wready) first_w_edge = cycle;
    if (rst_n && axi_rst_n && !previous_axi_rst_n) memory_release = cycle;
    if (memory_release >= 0 && cycle == memory_release + 1) begin
      first_cycle_arvalid = m_axi_arvalid;
      first_cycle_seen = 1;
    end
    if (rst_n && !axi_rst_n && dut.desc_rd.req_valid && dut.desc_rd.req_ready &&
        int'(dut.desc_rd.req.tenant) == AFTER_MEMORY) begin
      reads_waiting++;
    end
  end

  // Waits until both engines are well into a step of the tenant, and with traffic set until the
  // tenant also has a burst in flight. A step's weights can all be in the buffer early, so the
  // burst may belong to its state or output, or to the next step's loads.
  task automatic wait_mid_step(int tenant, bit traffic);
    longint start = cycle;
    while (int'(cov.phase_now(tenant)) == 0) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "tenant %0d never dispatched a step", tenant);
    end
    engine_groups = '{0, 0};
    while (!(engine_groups[0] >= MID_STEP_GROUPS && engine_groups[1] >= MID_STEP_GROUPS &&
             int'(cov.phase_now(tenant)) != 0 && (!traffic || bursts_open(tenant) > 0))) begin
      @(negedge clk);
      if (cycle - start > LIMIT) $fatal(1, "engines took %0d and %0d groups of tenant %0d", engine_groups[0],
                                        engine_groups[1], tenant);
    end
    $display("tenant %0d: reset with %0d and %0d groups taken by the engines, %0d reads and %0d writes in flight",
             tenant, engine_groups[0], engine_groups[1], reads_open[tenant], writes_open[tenant]);
  endtask

  task automatic test_engine_resets();
    logic [31:0] value;
    logic [1:0] resp;
    int index;
    cpl_t got;
    bit cut_in_flight;
    watchdog_limit = 4_000_000;
    settings_from_plusargs();
    deal_checks = 1;
    load_case("engine_resets");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    irq_mon.allowed = 16'h000F;

    // Block reset alone in mid-step, then ENGINES read in the first cycle after release
    setup_tenant(list.tenants[list.find_tenant(BLOCK_CUT)]);
    post_batch(BLOCK_CUT);
    wait_mid_step(BLOCK_CUT, 0);
    rst_n = 0;
    repeat (HOLD) @(negedge clk);
    rst_n = 1;
    block_release = -1;
    first_read_edge = -1;
    lite.read(17'(ENGINES_OFFSET), value, resp, 1);
    check(first_read_edge == block_release && block_release >= 0,
          $sformatf("read after the block reset accepted at cycle %0d, release edge at %0d", first_read_edge,
                    block_release));
    check(resp == 0 && value == 2, $sformatf("first read after the block reset: ENGINES %h, response %0d", value, resp));
    lite.reg_read(regs("STATUS"), value);
    check((value & regs("STATUS_QUIET")) != 0, $sformatf("STATUS after the block reset reads %h", value));
    tail[BLOCK_CUT] = 0;
    consumed[BLOCK_CUT] = 0;
    want_charge[BLOCK_CUT] = 0;
    want_jobs[BLOCK_CUT] = 0;
    forget_job(job_index(BLOCK_CUT, 0));

    // A job posted in the quiet period runs bit-exact after it
    setup_tenant(list.tenants[list.find_tenant(AFTER_BLOCK)]);
    expect_plain(job_index(AFTER_BLOCK, 0));
    post_batch(AFTER_BLOCK);
    wait_record(job_id_of(job_index(AFTER_BLOCK, 0)), 16'h1 << AFTER_BLOCK, LIMIT);

    // Memory-side reset alone in mid-step, with a job posted once the reset's answers are out
    setup_tenant(list.tenants[list.find_tenant(MEMORY_CUT)]);
    setup_tenant(list.tenants[list.find_tenant(AFTER_MEMORY)]);
    post_batch(MEMORY_CUT);
    wait_mid_step(MEMORY_CUT, 1);
    cut_in_flight = bursts_open(MEMORY_CUT) > 0;
    check(cut_in_flight, "no burst of the cut tenant in flight at the memory-side reset");
    axi_rst_n = 0;
    wait_cycles(ANSWER_CYCLES + 200);
    expect_plain(job_index(AFTER_MEMORY, 0));
    post_batch(AFTER_MEMORY);
    wait_cycles(MEMORY_HOLD - ANSWER_CYCLES - 200);
    check(reads_waiting > 0, "no descriptor read of the new job was taken during the memory-side reset");
    axi_rst_n = 1;
    wait_cycles(4);
    check(first_cycle_seen && first_cycle_arvalid === 1'b1,
          $sformatf("ARVALID %b in the first cycle after the memory-side reset, %0d reads waiting", first_cycle_arvalid,
                    reads_waiting));

    // The cut job ends with a bus error in its own layer and one of its frames
    index = job_index(MEMORY_CUT, 0);
    wait_record(job_id_of(index), 16'h1 << MEMORY_CUT, LIMIT);
    got = got_records[job_id_of(index)];
    check(got.status == ST_BUS && got.field == 0 && got.layer == 0 && got.frame < 16,
          $sformatf("job cut by the memory-side reset completed %0d/%0h/%0d/%0d", got.status, got.field, got.layer,
                    got.frame));
    want_records[got.job_id] = got;
    want_jobs[MEMORY_CUT]++;
    forget_job(index);
    wait_record(job_id_of(job_index(AFTER_MEMORY, 0)), 16'h1 << AFTER_MEMORY, LIMIT);

    check_outcome((16'h1 << AFTER_BLOCK) | (16'h1 << AFTER_MEMORY));

    // A second block reset, now idle, with a register write in the first cycle after release
    @(negedge clk);
    rst_n = 0;
    repeat (HOLD) @(negedge clk);
    rst_n = 1;
    block_release = -1;
    first_aw_edge = -1;
    first_w_edge = -1;
    lite.write(regs("QUANTUM"), QUANTUM_WRITTEN, resp, 4'hF, 1);
    check(resp == 0 && first_aw_edge == block_release && first_w_edge == block_release && block_release >= 0,
          $sformatf("write after the block reset answered %0d, AW taken at cycle %0d and W at %0d, release edge at %0d",
                    resp, first_aw_edge, first_w_edge, block_release));
    lite.reg_read(regs("QUANTUM"), value);
    check(value == QUANTUM_WRITTEN, $sformatf("QUANTUM reads %0d after its write in the first cycle", value));
    lite.reg_read(17'(ENGINES_OFFSET), value);
    check(value == 2, $sformatf("ENGINES reads %0d after the second block reset", value));
    $display("first cycles after release: ENGINES read taken at edge %0d of the first block reset, QUANTUM write taken at edge %0d of the second, ARVALID %b after the memory-side reset",
             first_read_edge, first_aw_edge, first_cycle_arvalid);
    $display("engine_resets: %0d and %0d groups, %0d and %0d units taken by the engines, each checked against the deal",
             deal_groups[0], deal_groups[1], deal_units[0], deal_units[1]);
    deal_report("engine_resets");
    finish("engine_resets");
  endtask
end
