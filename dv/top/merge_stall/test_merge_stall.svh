// State reads held back, so the engines wait on their cell records and at the merge, pnr build
if (1) begin : merge_stall
  localparam int STATE_READ_ID = 4;
  localparam int STATE_DELAY = 800;

  // Latency of each state read burst from its AR to its first beat, and the merge waits
  longint state_ar_cycles[$];
  bit state_in_burst = 0;
  longint state_bursts = 0;
  longint state_latency_min = -1;
  longint merge_wait_cycles[2] = '{0, 0};
  longint one_waiting_cycles = 0;

  always @(posedge clk) begin
    if (!axi_rst_n) begin
      state_ar_cycles.delete();
      state_in_burst = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'(STATE_READ_ID)) state_ar_cycles.push_back(cycle);
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 4'(STATE_READ_ID)) begin
        if (!state_in_burst && state_ar_cycles.size() != 0) begin
          automatic longint latency = cycle - state_ar_cycles.pop_front();
          state_bursts++;
          if (state_latency_min < 0 || latency < state_latency_min) state_latency_min = latency;
        end
        state_in_burst = !m_axi_rlast;
      end
    end
    for (int engine = 0; engine < 2; engine++) if (cov.merge_wait[engine]) merge_wait_cycles[engine]++;
    if (cov.merge_wait[0] != cov.merge_wait[1]) one_waiting_cycles++;
  end

  task automatic test_merge_stall();
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("merge_stall");
    mem.latency_min = 1;
    mem.latency_max = 120;
    mem.backpressure_pct = 10;
    mem.read_delay[STATE_READ_ID] = STATE_DELAY;
    reset_block();
    check_identity();
    run_case(1_500_000);

    // The stall must have been applied, or the run shows nothing
    check(state_bursts > 0 && state_latency_min >= STATE_DELAY,
          $sformatf("%0d state reads, the fastest answered after %0d cycles", state_bursts, state_latency_min));
    $display("merge_stall: %0d state reads of at least %0d cycles, merge waits %0d cycles on engine 0 and %0d on engine 1, %0d cycles with one engine waiting and the other not",
             state_bursts, state_latency_min, merge_wait_cycles[0], merge_wait_cycles[1], one_waiting_cycles);
    finish("merge_stall");
  endtask
end
