// Random steps of every layer type through bnp_act, checked chunk by chunk against a
// model of the arithmetic written from the specification. The testbench plays the
// scheduler (commands, kills) and the MAC (rows held until taken), throttles gate
// with random back-pressure and resets the unit once in mid-traffic. The unit is row
// engine ENGINE and gets the rows of the units u with u mod 2 = ENGINE.
module tb_act;
  import bnp_pkg::*;
  import bnp_arith_pkg::*;

  parameter int ENGINE = 0;

  localparam int WATCHDOG = 2_000_000;
  localparam int MAX_CELLS = 5;
  localparam int MAX_PROJ = 4;
  localparam int MIN_MID = 200;

  typedef struct {
    logic [TAG_W-1:0] tag;
    layer_type_e ltype;
    fc_act_e fc_act;
    requant_t gate_rq[8];
    requant_t proj_rq;
    requant_t out_rq;
    int scale;
    int cells;
    int proj;
  } cmd_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    bit killed;
  } outstanding_t;

  typedef struct {
    row_meta_t meta;
    int chunk;
    logic [ACT_LANES-1:0][ACT_OUT_W-1:0] value;
  } chunk_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  bnp_step_if step ();
  bnp_row_if row ();
  bnp_gate_if gate ();

  bnp_act #(
      .ENGINE(ENGINE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .row(row),
      .gate(gate)
  );

  // Settings
  int seed = 1;
  int steps = 120;
  int reset_step = 50;

  // Model state
  cmd_t cmd_by_tag[STEP_TAGS];
  outstanding_t outstanding[$];
  row_meta_t mac_rows[$];
  chunk_t expected[$];
  longint gru_r[STREAMS];
  bit row_shown;
  bit withdrawn;
  bit late_withdraw = 0;
  bit withdraw_due = 0;
  bit shown_dropped = 0;
  bit withdrawn_late = 0;
  int late_withdrawals = 0;
  int shown_cycle;
  bit shown_full_rate;
  int slow_rows = 0;
  int timed_rows = 0;
  int issued = 0;
  int finished = 0;
  int aborted = 0;
  int errors = 0;
  int cycles = 0;
  int ready_percent = 100;
  int kill_permille = 0;
  bit reset_done = 0;
  int reset_hold = 5;
  logic [TAG_W-1:0] recent_done_tag;
  bit recent_done_valid = 0;
  logic [TAG_W-1:0] kill_sent_tag;
  bit kill_sent = 0;
  logic [TAG_W-1:0] kill_before_tag;
  bit kill_before = 0;

  // Coverage
  int mid_sigmoid = 0;
  int mid_tanh = 0;
  int gru_n_rows = 0;
  int count_kind[4];
  int count_fc[4];
  int chunks_checked = 0;
  int late_chunks = 0;
  int stalls = 0;
  int kills = 0;
  int ignored_kills = 0;
  int empty_steps = 0;
  int empty_killed = 0;
  bit empty_pending = 0;
  logic [TAG_W-1:0] empty_pending_tag;

  function automatic longint model_value(cmd_t cmd, row_meta_t meta, int stream,
                                         longint sx, longint sh);
    longint qx;
    longint qh;
    longint a;
    longint y;
    requant_t pair_x;
    requant_t pair_h;
    bit use_tanh;
    if (meta.kind == RK_PROJ) return sat8(rq(sx, cmd.proj_rq.mult, cmd.proj_rq.shift));
    if (meta.kind == RK_FC) begin
      qx = sat24(rq(sx, cmd.gate_rq[0].mult, cmd.gate_rq[0].shift));
      if (cmd.fc_act == FA_NONE) return sat8(qx);
      if (cmd.fc_act == FA_RELU) return sat8(qx) < 0 ? 0 : sat8(qx);
      y = activate(cmd.fc_act == FA_TANH, sat_act(qx));
      return sat8(rq(y, cmd.out_rq.mult, cmd.out_rq.shift));
    end
    pair_x = cmd.gate_rq[2*meta.gate];
    pair_h = cmd.gate_rq[2*meta.gate+1];
    qx = sat24(rq(sx, pair_x.mult, pair_x.shift));
    qh = sat24(rq(sh, pair_h.mult, pair_h.shift));
    if (cmd.ltype == LT_GRU && meta.gate == GATE_N) begin
      a = sat_act(qx + sat24(rq(qh, gru_r[stream], 14)));
      use_tanh = 1'b1;
    end else begin
      a = sat_act(qx + qh);
      use_tanh = cmd.ltype == LT_GRU ? 1'b0 : meta.gate == GATE_G;
    end
    y = activate(use_tanh, a);
    if (cmd.ltype == LT_GRU && meta.gate == GATE_R) gru_r[stream] = y;
    if (y != 0 && y != 16384 && y != -16384) begin
      if (use_tanh) mid_tanh++;
      else mid_sigmoid++;
    end
    return y;
  endfunction

  // Stimulus
  function automatic requant_t random_pair(int scale);
    requant_t pair;
    pair.reserved = 10'($urandom);
    unique case ($urandom_range(0, 9))
      0: begin
        pair.mult = 16'($urandom);
        pair.shift = 6'($urandom_range(0, SHIFT_MAX));
      end
      1: begin
        pair.mult = $urandom_range(0, 1) ? 16'hFFFF : 16'($urandom_range(0, 3));
        pair.shift = $urandom_range(0, 1) ? 6'(SHIFT_MAX) : 6'($urandom_range(0, 2));
      end
      default: begin
        pair.mult = 16'($urandom_range(1 << 15, (1 << 16) - 1));
        pair.shift = 6'(scale + 16);
      end
    endcase
    return pair;
  endfunction

  function automatic logic [ACC_W-1:0] random_acc(int scale);
    unique case ($urandom_range(0, 9))
      0: return ACC_W'($urandom);
      1: return $urandom_range(0, 1) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      2: return ACC_W'($signed(ACC_W'($urandom_range(0, 64))) - 32);
      default: begin
        longint span = longint'(1) <<< (scale + 15);
        return ACC_W'(longint'($urandom_range(0, 32'(2 * span))) - span);
      end
    endcase
  endfunction

  function automatic cmd_t random_cmd(logic [TAG_W-1:0] tag);
    cmd_t cmd;
    cmd.tag = tag;
    cmd.ltype = layer_type_e'($urandom_range(0, 3));
    cmd.fc_act = fc_act_e'($urandom_range(0, 3));
    cmd.scale = $urandom_range(0, 15);
    for (int pair = 0; pair < 8; pair++) cmd.gate_rq[pair] = random_pair(cmd.scale);
    cmd.proj_rq = random_pair(cmd.scale);
    cmd.out_rq = random_pair(cmd.scale);
    if (cmd.ltype == LT_FC && $urandom_range(0, 1)) begin
      cmd.out_rq.mult = 16'($urandom_range(1 << 15, (1 << 16) - 1));
      cmd.out_rq.shift = 6'($urandom_range(16, 26));
    end
    // One unit often, so that engine 1 has none of a phase
    cmd.cells = $urandom_range(0, 3) == 0 ? 1 : $urandom_range(1, MAX_CELLS);
    cmd.proj = cmd.ltype != LT_PLSTM ? 0 : $urandom_range(0, 2) == 0 ? 1 : $urandom_range(1, MAX_PROJ);
    return cmd;
  endfunction

  // This engine's units of a step: u = ENGINE, ENGINE + 2 and so on, row.index the
  // global unit and row.last on the engine's own last row of each phase
  function automatic bit step_empty(cmd_t cmd);
    return cmd.cells <= ENGINE && cmd.proj <= ENGINE;
  endfunction

  function automatic void queue_rows(cmd_t cmd);
    int gates = cmd.ltype == LT_GRU ? 3 : 4;
    row_meta_t meta;
    meta.tag = cmd.tag;
    if (cmd.ltype == LT_FC) begin
      for (int index = ENGINE; index < cmd.cells; index += ENGINES) begin
        meta.kind = RK_FC;
        meta.gate = '0;
        meta.index = ROW_W'(index);
        meta.last = index + ENGINES >= cmd.cells;
        mac_rows.push_back(meta);
      end
      return;
    end
    for (int cell_index = ENGINE; cell_index < cmd.cells; cell_index += ENGINES) begin
      for (int gate_index = 0; gate_index < gates; gate_index++) begin
        meta.kind = RK_GATE;
        meta.gate = 2'(gate_index);
        meta.index = ROW_W'(cell_index);
        meta.last = cell_index + ENGINES >= cmd.cells && gate_index == gates - 1;
        mac_rows.push_back(meta);
      end
    end
    for (int index = ENGINE; index < cmd.proj; index += ENGINES) begin
      meta.kind = RK_PROJ;
      meta.gate = '0;
      meta.index = ROW_W'(index);
      meta.last = index + ENGINES >= cmd.proj;
      mac_rows.push_back(meta);
    end
  endfunction

  // Present a new row and queue its expected chunks
  task automatic show_row();
    cmd_t cmd = cmd_by_tag[mac_rows[0].tag];
    chunk_t item;
    row.meta <= mac_rows[0];
    item.meta = mac_rows[0];
    count_kind[mac_rows[0].kind]++;
    if (mac_rows[0].kind == RK_FC) count_fc[cmd.fc_act]++;
    if (cmd.ltype == LT_GRU && mac_rows[0].kind == RK_GATE && mac_rows[0].gate == GATE_N) begin
      gru_n_rows++;
    end
    for (int chunk = 0; chunk < ACT_CHUNKS; chunk++) begin
      item.chunk = chunk;
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        int stream = chunk * ACT_LANES + lane;
        logic [ACC_W-1:0] sx = random_acc(cmd.scale);
        logic [ACC_W-1:0] sh = random_acc(cmd.scale);
        row.acc_x[stream] <= sx;
        row.acc_h[stream] <= sh;
        item.value[lane] = ACT_OUT_W'(model_value(cmd, mac_rows[0], stream,
                                                  longint'($signed(sx)), longint'($signed(sh))));
      end
      expected.push_back(item);
    end
    row.valid <= 1'b1;
    row_shown = 1'b1;
    shown_cycle = cycles;
    shown_full_rate = ready_percent == 100;
  endtask

  function automatic void drop_tag(logic [TAG_W-1:0] tag);
    row_meta_t rows_left[$];
    chunk_t chunks_left[$];
    foreach (mac_rows[index]) if (mac_rows[index].tag != tag) rows_left.push_back(mac_rows[index]);
    foreach (expected[index]) if (expected[index].meta.tag != tag) chunks_left.push_back(expected[index]);
    mac_rows = rows_left;
    expected = chunks_left;
  endfunction

  function automatic bit tag_busy(logic [TAG_W-1:0] tag);
    foreach (outstanding[index]) if (outstanding[index].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit step_has_rows(logic [TAG_W-1:0] tag);
    foreach (mac_rows[index]) if (mac_rows[index].tag == tag) return 1'b1;
    foreach (expected[index]) if (expected[index].meta.tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycles, message);
  endfunction

  // One process plays every neighbour: it samples the handshakes of the cycle that
  // ends and drives the next cycle with nonblocking assignments.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog after %0d cycles, %0d of %0d steps finished", cycles, finished, steps);
      $fatal(1, "FAIL act");
    end

    step.cmd_valid <= 1'b0;
    step.kill_valid <= 1'b0;

    if (reset_hold > 0) begin
      reset_hold <= reset_hold - 1;
      rst_n <= reset_hold == 1;
    end else if (rst_n) begin
      // Gate transfers. A chunk of a step may still leave in the cycle its kill is seen.
      if (gate.valid) begin
        if (!gate.ready) stalls++;
        else if (kill_sent && gate.meta.tag == kill_sent_tag) late_chunks++;
        else if (expected.size() == 0) fail($sformatf("unexpected chunk of tag %0d", gate.meta.tag));
        else if (gate.meta !== expected[0].meta || gate.chunk !== CHUNK_W'(expected[0].chunk) ||
                 gate.value !== expected[0].value) begin
          $display("  got tag %0d kind %0d gate %0d index %0d chunk %0d", gate.meta.tag,
                   gate.meta.kind, gate.meta.gate, gate.meta.index, gate.chunk);
          $display("  expected tag %0d kind %0d gate %0d index %0d chunk %0d", expected[0].meta.tag,
                   expected[0].meta.kind, expected[0].meta.gate, expected[0].meta.index,
                   expected[0].chunk);
          for (int lane = 0; lane < ACT_LANES; lane++) begin
            automatic logic signed [ACT_OUT_W-1:0] got = gate.value[lane];
            automatic logic signed [ACT_OUT_W-1:0] want = expected[0].value[lane];
            if (got !== want) $display("  lane %0d: got %0d expected %0d", lane, got, want);
          end
          fail("chunk mismatch");
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
          chunks_checked++;
        end
      end

      // Row transfers. Without back-pressure every row, GRU n rows included, takes
      // ACT_CHUNKS cycles. A killed row that is still on show may be taken as well.
      withdrawn_late = 1'b0;
      if (row.valid && row.ready && shown_full_rate && ready_percent == 100 && !shown_dropped) begin
        timed_rows++;
        if (cycles - shown_cycle != ACT_CHUNKS) begin
          slow_rows++;
          fail($sformatf("row taken after %0d cycles", cycles - shown_cycle));
        end
      end
      if (row.valid && row.ready) begin
        if (!shown_dropped) void'(mac_rows.pop_front());
        row.valid <= 1'b0;
        row_shown = 1'b0;
        shown_dropped = 1'b0;
      end else if (withdraw_due && row_shown) begin
        row.valid <= 1'b0;
        row_shown = 1'b0;
        shown_dropped = 1'b0;
        withdrawn_late = 1'b1;
        late_withdrawals++;
      end
      withdraw_due = 1'b0;

      // Done reports, in command order
      if (step.done_valid) begin
        if (outstanding.size() == 0) begin
          fail($sformatf("done for tag %0d with nothing outstanding", step.done_tag));
        end else if (step.done_tag != outstanding[0].tag) begin
          fail($sformatf("done for tag %0d, expected %0d", step.done_tag, outstanding[0].tag));
          void'(outstanding.pop_front());
        end else begin
          if ((kill_sent && step.done_tag == kill_sent_tag) ||
              (kill_before && step.done_tag == kill_before_tag)) begin
            // Reported in the cycle of its kill, so the kill is ignored
            if (step.done_status == ST_ABORTED) aborted++;
          end else if (outstanding[0].killed) begin
            if (step.done_status != ST_ABORTED) fail("killed step not reported aborted");
            aborted++;
          end else begin
            if (step.done_status != ST_OK) fail("step not reported OK");
            if (step_has_rows(step.done_tag)) fail("step reported before its last chunk");
          end
          recent_done_tag = step.done_tag;
          recent_done_valid = 1'b1;
          finished++;
          void'(outstanding.pop_front());
        end
      end

      // Kill a step in flight, or now and then one already reported. A kill seen in the
      // cycle the unit decides a done, one before the report, is ignored as well.
      kill_before = kill_sent;
      kill_before_tag = kill_sent_tag;
      kill_sent = 1'b0;
      withdrawn = 1'b0;
      if (empty_pending) begin
        // A step without a unit here, killed in the cycle after its command
        foreach (outstanding[index]) begin
          if (outstanding[index].tag == empty_pending_tag) outstanding[index].killed = 1'b1;
        end
        step.kill_valid <= 1'b1;
        step.kill_tag <= empty_pending_tag;
        kill_sent = 1'b1;
        kill_sent_tag = empty_pending_tag;
        empty_pending = 1'b0;
        empty_killed++;
        kills++;
      end else if ($urandom_range(0, 999) < kill_permille && outstanding.size() != 0) begin
        automatic int victim = $urandom_range(0, outstanding.size() - 1);
        if (!outstanding[victim].killed) begin
          step.kill_valid <= 1'b1;
          step.kill_tag <= outstanding[victim].tag;
          kill_sent = 1'b1;
          kill_sent_tag = outstanding[victim].tag;
          outstanding[victim].killed = 1'b1;
          drop_tag(outstanding[victim].tag);
          // With +late_withdraw the killed row stays on show in its kill cycle and
          // leaves in the next, as the MAC array's hold register does it
          if (row_shown && row.meta.tag == outstanding[victim].tag) begin
            if (late_withdraw) begin
              withdraw_due = 1'b1;
              shown_dropped = 1'b1;
            end else begin
              row.valid <= 1'b0;
              row_shown = 1'b0;
              withdrawn = 1'b1;
            end
          end
          kills++;
        end
      end else if ($urandom_range(0, 999) < kill_permille && recent_done_valid &&
                   !tag_busy(recent_done_tag)) begin
        step.kill_valid <= 1'b1;
        step.kill_tag <= recent_done_tag;
        kill_sent = 1'b1;
        kill_sent_tag = recent_done_tag;
        ignored_kills++;
      end

      // Next row, after a random gap; never one of a command sent in this cycle. No row
      // is shown in the cycle in which a killed row is withdrawn.
      if (!row_shown && !withdrawn && !withdrawn_late && mac_rows.size() != 0 &&
          $urandom_range(0, 3) != 0) show_row();

      // New command
      if (step.cmd_ready && outstanding.size() < 2 && issued < steps &&
          !(issued == reset_step && !reset_done) && $urandom_range(0, 3) == 0) begin
        automatic logic [TAG_W-1:0] tag;
        // The scheduler never reuses a tag in the cycle it kills that tag
        do tag = TAG_W'($urandom); while (tag_busy(tag) || (kill_sent && tag == kill_sent_tag));
        cmd_by_tag[tag] = random_cmd(tag);
        step.cmd_valid <= 1'b1;
        step.cmd.tag <= tag;
        step.cmd.ltype <= cmd_by_tag[tag].ltype;
        step.cmd.fc_act <= cmd_by_tag[tag].fc_act;
        for (int pair = 0; pair < 8; pair++) step.cmd.gate_rq[pair] <= cmd_by_tag[tag].gate_rq[pair];
        step.cmd.proj_rq <= cmd_by_tag[tag].proj_rq;
        step.cmd.out_rq <= cmd_by_tag[tag].out_rq;
        step.cmd.cells <= DIM_W'(cmd_by_tag[tag].cells);
        step.cmd.proj <= DIM_W'(cmd_by_tag[tag].proj);
        outstanding.push_back('{tag: tag, killed: 1'b0});
        queue_rows(cmd_by_tag[tag]);
        issued++;
        // Now and then a step without a unit here is killed in its command cycle or the
        // next one, before it can be reported
        if (step_empty(cmd_by_tag[tag])) begin
          empty_steps++;
          if (!kill_sent && $urandom_range(0, 3) == 0) begin
            step.kill_valid <= 1'b1;
            step.kill_tag <= tag;
            kill_sent = 1'b1;
            kill_sent_tag = tag;
            outstanding[outstanding.size()-1].killed = 1'b1;
            empty_killed++;
            kills++;
          end else if ($urandom_range(0, 2) == 0) begin
            empty_pending = 1'b1;
            empty_pending_tag = tag;
          end
        end
        if (recent_done_valid && recent_done_tag == tag) recent_done_valid = 1'b0;
      end

      gate.ready <= $urandom_range(0, 99) < ready_percent;

      // Reset in mid-traffic, once
      if (issued == reset_step && !reset_done && (row_shown || outstanding.size() == 0) &&
          cycles % 7 == 0) begin
        $display("cycle %0d: reset with %0d steps outstanding", cycles, outstanding.size());
        reset_done = 1'b1;
        rst_n <= 1'b0;
        reset_hold <= 4;
        outstanding.delete();
        mac_rows.delete();
        expected.delete();
        row.valid <= 1'b0;
        row_shown = 1'b0;
        shown_dropped = 1'b0;
        withdraw_due = 1'b0;
        recent_done_valid = 1'b0;
        empty_pending = 1'b0;
      end
    end
  end

  // Phases of back-pressure and kills
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("reset_step=%d", reset_step));
    late_withdraw = $test$plusargs("late_withdraw");
    void'($urandom(seed));
    $display("seed %0d, %0d steps, ACT_LANES %0d, ACT_CHUNKS %0d", seed, steps, ACT_LANES, ACT_CHUNKS);
    for (int kind = 0; kind < 4; kind++) begin
      count_kind[kind] = 0;
      count_fc[kind] = 0;
    end

    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    row.valid = 1'b0;
    row.meta = '0;
    row.acc_x = '0;
    row.acc_h = '0;
    gate.ready = 1'b1;
    row_shown = 1'b0;

    wait (issued >= steps / 4);
    ready_percent = 60;
    wait (issued >= steps / 2);
    ready_percent = 25;
    kill_permille = 8;
    wait (issued >= 3 * steps / 4);
    ready_percent = 80;
    kill_permille = 2;
    wait (issued >= steps && outstanding.size() == 0);
    repeat (50) @(posedge clk);

    $display("%0d steps finished (%0d aborted), %0d chunks checked, %0d stalled cycles",
             finished, aborted, chunks_checked, stalls);
    $display("rows: gate %0d, proj %0d, fc %0d (none %0d, relu %0d, sigmoid %0d, tanh %0d)",
             count_kind[RK_GATE], count_kind[RK_PROJ], count_kind[RK_FC], count_fc[FA_NONE],
             count_fc[FA_RELU], count_fc[FA_SIGMOID], count_fc[FA_TANH]);
    $display("%0d rows timed at full rate, %0d slow", timed_rows, slow_rows);
    if (late_withdraw) begin
      $display("%0d killed rows withdrawn in the cycle after their kill", late_withdrawals);
      if (late_withdrawals == 0) fail("no killed row was withdrawn after its kill cycle");
    end
    if (timed_rows == 0) fail("no row was timed at full rate");
    $display("engine %0d: %0d steps without a unit here, %0d of them killed early", ENGINE,
             empty_steps, empty_killed);
    if (ENGINE > 0 && (empty_steps == 0 || empty_killed == 0)) begin
      fail("no step without a unit here, or none killed");
    end
    $display("mid-range sigmoid %0d, tanh %0d, GRU n rows %0d, kills %0d, ignored kills %0d",
             mid_sigmoid, mid_tanh, gru_n_rows, kills, ignored_kills);
    if (expected.size() != 0) fail($sformatf("%0d chunks never arrived", expected.size()));
    if (!reset_done) fail("the reset in mid-traffic never happened");
    if (mid_sigmoid < MIN_MID || mid_tanh < MIN_MID) fail("too few mid-range activations");
    if (gru_n_rows == 0 || count_kind[RK_PROJ] == 0 || kills == 0 || stalls == 0) begin
      fail("stimulus missed GRU n rows, projection rows, kills or stalls");
    end
    for (int act = 0; act < 4; act++) if (count_fc[act] == 0) fail("an FC activation was never used");
    if (errors != 0) $fatal(1, "FAIL act: %0d errors", errors);
    $display("PASS act");
    $finish;
  end

endmodule
