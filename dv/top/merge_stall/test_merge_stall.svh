// State reads held back, so that one engine waits at the merge while the other runs, pnr build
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

  // Cycles in which engine e has a column held at the merge and offers its next one, while the
  // oldest column the merge still needs is the other engine's, not yet offered, and that engine
  // takes groups with the state writes flowing. Waits are counted by whether the owed column
  // belongs to the waiting column's step or to an older one.
  longint order_wait_cycles[2] = '{0, 0};
  longint order_waits[2] = '{0, 0};
  longint order_waits_same_step = 0;
  longint order_waits_older_step = 0;
  longint order_wait_longest[2] = '{0, 0};
  longint order_wait_start[2] = '{0, 0};
  bit order_wait_older[2] = '{0, 0};
  bit order_waiting[2] = '{0, 0};

  // Cycles in which engine e has a group offered and cannot take it while the other engine
  // takes one, and cycles in which the two engines take groups of different steps
  longint held_cycles[2] = '{0, 0};
  longint cross_step_cycles = 0;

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
    if (rst_n && dut.grp[0].valid && dut.grp[0].ready && dut.grp[1].valid && dut.grp[1].ready &&
        dut.grp[0].group.tag != dut.grp[1].group.tag) begin
      cross_step_cycles++;
    end
    for (int engine = 0; engine < 2; engine++) begin
      automatic bit [1:0] column_valid = {dut.col_bus[1].valid, dut.col_bus[0].valid};
      automatic int column_tag = engine == 0 ? int'(dut.col_bus[0].tag) : int'(dut.col_bus[1].tag);
      automatic int column_unit = engine == 0 ? int'(dut.col_bus[0].col) : int'(dut.col_bus[1].col);
      automatic bit [1:0] taking = {dut.grp[1].valid && dut.grp[1].ready, dut.grp[0].valid && dut.grp[0].ready};
      automatic int owed_tag;
      automatic int owed_engine;
      automatic int owed_unit;
      automatic bit now;
      merge_owed(owed_tag, owed_engine, owed_unit);
      now = rst_n && axi_rst_n && cov.merge_wait[engine] && owed_engine == 1 - engine && !column_valid[1-engine] &&
          taking[1-engine] && !(dut.st_wr.req_valid && !dut.st_wr.req_ready) &&
          !(dut.st_wr.data_valid && !dut.st_wr.data_ready);
      if (now) order_wait_cycles[engine]++;
      if (now && !order_waiting[engine]) begin
        order_wait_start[engine] = cycle;
        order_wait_older[engine] = owed_tag != column_tag;
        if (owed_tag == column_tag) order_waits_same_step++;
        else order_waits_older_step++;
        if (order_waits[0] + order_waits[1] < 8) begin
          $display("merge_stall: cycle %0d, engine %0d offers unit %0d of tag %0d (tenant %0d, type %0d) behind a held column, unit %0d of tag %0d (tenant %0d, type %0d) owed by engine %0d, which takes unit %0d of tag %0d",
                   cycle, engine, column_unit, column_tag, deal_steps[column_tag].tenant, deal_steps[column_tag].ltype,
                   owed_unit, owed_tag, deal_steps[owed_tag].tenant, deal_steps[owed_tag].ltype, owed_engine,
                   deal_unit_now[1-engine], deal_tag_now[1-engine]);
        end
      end
      if (!now && order_waiting[engine] && cycle - order_wait_start[engine] > order_wait_longest[order_wait_older[engine]]) begin
        order_wait_longest[order_wait_older[engine]] = cycle - order_wait_start[engine];
      end
      if (rst_n && axi_rst_n && !taking[engine] && (engine == 0 ? dut.grp[0].valid : dut.grp[1].valid) &&
          taking[1-engine]) begin
        held_cycles[engine]++;
      end
      if (now && !order_waiting[engine]) order_waits[engine]++;
      order_waiting[engine] = now;
    end
  end

  task automatic test_merge_stall();
    int delay = STATE_DELAY;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    void'($value$plusargs("state_delay=%d", delay));
    deal_checks = 1;
    deal_complete = 1;
    load_case("merge_stall");
    mem.latency_min = 1;
    mem.latency_max = 120;
    mem.backpressure_pct = 10;
    mem.read_delay[STATE_READ_ID] = delay;
    reset_block();
    check_identity();
    run_case(1_500_000);

    // The stall must have been applied, or the run shows nothing
    check(state_bursts > 0 && state_latency_min >= delay,
          $sformatf("%0d state reads, the fastest answered after %0d cycles", state_bursts, state_latency_min));
    $display("merge_stall: %0d state reads of at least %0d cycles, merge waits %0d cycles on engine 0 and %0d on engine 1, %0d cycles with one engine waiting and the other not",
             state_bursts, state_latency_min, merge_wait_cycles[0], merge_wait_cycles[1], one_waiting_cycles);
    $display("merge_stall: engine 0 waited at the merge %0d times (%0d cycles) and engine 1 %0d times (%0d cycles) while the other engine took groups, %0d steps dealt and merged",
             order_waits[0], order_wait_cycles[0], order_waits[1], order_wait_cycles[1], deal_steps_checked);
    $display("merge_stall: %0d of those waits on a unit of the waiting column's own step (longest %0d cycles) and %0d on one of an older step (longest %0d cycles)",
             order_waits_same_step, order_wait_longest[0], order_waits_older_step, order_wait_longest[1]);
    $display("merge_stall: %0d and %0d columns of the two engines checked against the deal", column_count[0],
             column_count[1]);
    $display("merge_stall: engine 0 held with a group offered for %0d cycles and engine 1 for %0d while the other took groups, %0d cycles with the engines on different steps",
             held_cycles[0], held_cycles[1], cross_step_cycles);
    check(order_wait_cycles[0] + order_wait_cycles[1] > 0,
          "no cycle in which one engine waited at the merge while the other took groups");
    deal_report("merge_stall");
    finish("merge_stall");
  endtask
end
