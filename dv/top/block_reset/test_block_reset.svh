// Block reset alone, then both resets together, each in mid-traffic, pnr build
if (1) begin : block_reset
  localparam int HOLD = 12;
  localparam int QUIET_CYCLES = 4096;
  localparam logic [31:0] QUANTUM_AFTER_RESET = 32'd36_864;
  localparam logic [31:0] QUANTUM_WRITTEN = 32'd1_234;

  // Port rules at every edge where a reset is sampled low
  logic previous_rst_n = 0;
  logic previous_axi_rst_n = 0;
  logic previous_arvalid_seen = 0;
  logic previous_arready_seen = 0;
  logic previous_awvalid_seen = 0;
  logic previous_awready_seen = 0;
  int low_edges = 0;
  longint release_edge = -1;
  longint first_read_edge = -1;
  longint last_owed_beat = -1;
  longint first_new_address = -1;
  longint owed_beats = 0;
  longint lite_faults = 0;
  longint master_faults = 0;
  bit armed = 0;

  function automatic void port_fault(ref longint count, input string what);
    count++;
    if (count <= 5) check(0, $sformatf("%s at cycle %0d", what, cycle));
  endfunction

  always @(posedge clk) begin
    automatic bit new_ar = m_axi_arvalid && !(previous_arvalid_seen && !previous_arready_seen);
    automatic bit new_aw = m_axi_awvalid && !(previous_awvalid_seen && !previous_awready_seen);
    previous_rst_n <= rst_n;
    previous_axi_rst_n <= axi_rst_n;
    previous_arvalid_seen <= m_axi_arvalid;
    previous_arready_seen <= m_axi_arready;
    previous_awvalid_seen <= m_axi_awvalid;
    previous_awready_seen <= m_axi_awready;
    low_edges <= rst_n ? 0 : low_edges + 1;

    if (!rst_n && armed) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        port_fault(lite_faults, "AXI4-Lite ready or valid high at an edge with rst_n low");
      end
      if (m_axi_rready || m_axi_bready) port_fault(master_faults, "RREADY or BREADY high at an edge with rst_n low");
      if (axi_rst_n && low_edges >= 1 && (new_ar || new_aw)) begin
        port_fault(master_faults, "new AXI4 address raised while rst_n is low");
      end
      if (axi_rst_n && m_axi_wvalid && m_axi_wready) begin
        owed_beats++;
        last_owed_beat = cycle;
        if (low_edges >= 1 && (m_axi_wstrb != 0 || m_axi_wdata != 0)) begin
          port_fault(master_faults, "owed write beat with data or strobes while rst_n is low");
        end
      end
    end
    if (!axi_rst_n && armed && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready)) begin
      port_fault(master_faults, "AXI4 valid or ready high at an edge with axi_rst_n low");
    end

    // Release edge, the first register read after it, and the first address after a reset alone
    if (rst_n && !previous_rst_n) release_edge = cycle;
    if (rst_n && release_edge >= 0 && first_read_edge < 0 && s_axil_arvalid && s_axil_arready) begin
      first_read_edge = cycle;
    end
    if (rst_n && axi_rst_n && m_axi_wvalid && m_axi_wready && m_axi_wstrb == 0 && first_new_address < 0) begin
      last_owed_beat = cycle;
    end
    if (rst_n && release_edge >= 0 && first_new_address < 0 && (new_ar || new_aw)) first_new_address = cycle;
  end

  task automatic wait_traffic();
    longint waited = 0;
    while (!(mem.reads_outstanding > 0 && mem.writes_outstanding > 0)) begin
      @(negedge clk);
      if (++waited > 1_000_000) $fatal(1, "never saw reads and writes outstanding together");
    end
    $display("reset with %0d reads and %0d writes outstanding at cycle %0d", mem.reads_outstanding,
             mem.writes_outstanding, cycle);
  endtask

  // Register read presented before the release edge, so it must complete at that edge
  task automatic first_read();
    logic [31:0] value;
    logic [1:0] resp;
    release_edge = -1;
    first_read_edge = -1;
    lite.read(17'(regs("QUANTUM")), value, resp, 1);
    check(first_read_edge == release_edge && release_edge >= 0,
          $sformatf("read after release accepted at cycle %0d, release edge at %0d", first_read_edge, release_edge));
    check(resp == 0 && value == QUANTUM_AFTER_RESET, $sformatf("first read after reset: QUANTUM %0d, response %0d", value,
                                                          resp));
  endtask

  // The cut jobs leave their regions undefined
  task automatic forget_batch(int batch);
    foreach (list.jobs[index]) begin
      if (list.jobs[index].batch == batch) begin
        void'(model.run_job(list.jobs[index].desc));
        foreach (model.written[span]) skip_ranges.push_back(model.written[span]);
      end
    end
  endtask

  task automatic forget_tenant(int tenant);
    tail[tenant] = 0;
    consumed[tenant] = 0;
    want_charge[tenant] = 0;
    want_jobs[tenant] = 0;
  endtask

  task automatic test_block_reset();
    logic [31:0] value;
    longint waited = 0;
    longint doorbell;
    watchdog_limit = 6_000_000;
    settings_from_plusargs();
    load_case("resets");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    armed = 1;
    check_identity();
    irq_mon.allowed = 16'h000F;

    // Block reset alone with the first tenant's traffic on the bus
    setup_tenant(list.tenants[0]);
    lite.reg_write(regs("QUANTUM"), QUANTUM_WRITTEN);
    post_batch(0);
    wait_traffic();
    owed_beats = 0;
    last_owed_beat = -1;
    first_new_address = -1;
    rst_n = 0;
    repeat (HOLD) @(negedge clk);
    rst_n = 1;
    first_read();
    lite.reg_read(regs("STATUS"), value);
    check((value & regs("STATUS_QUIET")) != 0 && (value & regs("STATUS_IDLE")) == 0,
          $sformatf("STATUS after the block reset reads %h", value));
    forget_tenant(0);

    // New job posted during the quiet period
    setup_tenant(list.tenants[1]);
    post_batch(1);
    collect(16'h2, 1, 1_500_000);
    waited = 0;
    do begin
      lite.reg_read(regs("STATUS"), value);
      if (++waited > 10_000) $fatal(1, "STATUS never idle, reads %h", value);
    end while ((value & regs("STATUS_IDLE")) == 0);
    check((value & regs("STATUS_QUIET")) == 0, "quiet period still running when idle");
    $display("block reset: %0d owed beats, last at %0d, release edge %0d, first new address at %0d", owed_beats,
             last_owed_beat, release_edge, first_new_address);
    check(first_new_address - (last_owed_beat > release_edge ? last_owed_beat : release_edge) >= QUIET_CYCLES,
          "master issued an address within the quiet period");
    forget_batch(0);
    run_reference(1);

    // Both resets together with the third tenant's traffic on the bus
    setup_tenant(list.tenants[2]);
    lite.reg_write(regs("QUANTUM"), QUANTUM_WRITTEN);
    post_batch(2);
    wait_traffic();
    rst_n = 0;
    axi_rst_n = 0;
    repeat (HOLD) @(negedge clk);
    rst_n = 1;
    axi_rst_n = 1;
    first_read();
    check(m_axi_rready === 1'b1 && m_axi_bready === 1'b1, "RREADY or BREADY low after both resets");
    lite.reg_read(regs("STATUS"), value);
    check((value & (regs("STATUS_QUIET") | regs("STATUS_IDLE"))) == regs("STATUS_IDLE"),
          $sformatf("STATUS after both resets reads %h", value));
    for (int tenant = 0; tenant < 3; tenant++) forget_tenant(tenant);

    // New job at once, with no quiet period
    setup_tenant(list.tenants[3]);
    doorbell = cycle;
    first_new_address = -1;
    post_batch(3);
    while (first_new_address < 0) begin
      @(negedge clk);
      if (cycle - doorbell > QUIET_CYCLES) $fatal(1, "no address within %0d cycles of the doorbell", QUIET_CYCLES);
    end
    $display("both resets: first address %0d cycles after the doorbell", first_new_address - doorbell);
    collect(16'h8, 1, 1_500_000);
    forget_batch(2);
    run_reference(3);

    check_results();
    finish("block_reset");
  endtask
end
