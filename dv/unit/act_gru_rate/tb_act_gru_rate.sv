// One GRU layer of four-group rows through bnp_act, fed as fast as the MAC array
// finishes them. The array model issues one group per cycle and stalls while a
// finished row finds the hold register full. The unit is engine 0 of a layer of
// 2 * CELLS cells, so it gets every other cell. The layer must take no more than its
// array cycles plus the unit's pipeline depth, and every chunk must match the model.
module tb_act_gru_rate;
  import bnp_pkg::*;
  import bnp_arith_pkg::*;

  localparam int CELLS = 48;
  localparam int GATES = 3;
  localparam int ROWS = CELLS * GATES;
  localparam int GROUPS = 4;
  localparam int WATCHDOG = 20_000;
  localparam logic [TAG_W-1:0] TAG = 2'd1;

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

  bnp_act u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .row(row),
      .gate(gate)
  );

  // A row that enters the hold register in cycle t has its last chunk at the gate
  // port in cycle t + ACT_CHUNKS + STAGES: ACT_CHUNKS - 1 cycles to issue its chunks,
  // then STAGES pipeline registers and the output buffer.
  int pipeline_depth;

  requant_t gate_rq[8];
  longint gru_r[STREAMS];
  chunk_t expected[$];
  int cycles = 0;
  int errors = 0;
  int chunks_checked = 0;
  int rows_sent = 0;
  int groups_done = 0;
  int stall_cycles = 0;
  int first_cycle = -1;
  int last_cycle = -1;
  bit started = 0;
  bit send_command = 0;
  bit command_sent = 0;
  bit hold_full = 0;
  bit done_seen = 0;

  function automatic longint model_value(row_meta_t meta, int stream, longint sx, longint sh);
    requant_t pair_x = gate_rq[2*meta.gate];
    requant_t pair_h = gate_rq[2*meta.gate+1];
    longint qx = sat24(rq(sx, pair_x.mult, pair_x.shift));
    longint qh = sat24(rq(sh, pair_h.mult, pair_h.shift));
    longint y;
    if (meta.gate == GATE_N) qh = sat24(rq(qh, gru_r[stream], 14));
    y = activate(meta.gate == GATE_N, sat_act(qx + qh));
    if (meta.gate == GATE_R) gru_r[stream] = y;
    return y;
  endfunction

  function automatic logic [ACC_W-1:0] random_acc();
    return ACC_W'(longint'($urandom_range(0, 1 << 22)) - (1 << 21));
  endfunction

  // Put the next finished row into the hold register and queue its chunks
  task automatic show_row();
    row_meta_t meta;
    chunk_t item;
    meta.tag = TAG;
    meta.kind = RK_GATE;
    meta.gate = 2'(rows_sent % GATES);
    meta.index = ROW_W'(ENGINES * (rows_sent / GATES));
    meta.last = rows_sent == ROWS - 1;
    item.meta = meta;
    for (int chunk = 0; chunk < ACT_CHUNKS; chunk++) begin
      item.chunk = chunk;
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        int stream = chunk * ACT_LANES + lane;
        logic [ACC_W-1:0] sx = random_acc();
        logic [ACC_W-1:0] sh = random_acc();
        row.acc_x[stream] <= sx;
        row.acc_h[stream] <= sh;
        item.value[lane] = ACT_OUT_W'(model_value(meta, stream, longint'($signed(sx)),
                                                  longint'($signed(sh))));
      end
      expected.push_back(item);
    end
    row.meta <= meta;
    row.valid <= 1'b1;
    hold_full = 1'b1;
    rows_sent++;
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "FAIL act_gru_rate: watchdog, %0d chunks checked, %0d rows sent", chunks_checked, rows_sent);
    step.cmd_valid <= 1'b0;

    // The command goes out alone, and the array starts in the cycle after it
    if (send_command) begin
      step.cmd_valid <= 1'b1;
      send_command = 1'b0;
      command_sent = 1'b1;
    end else if (command_sent) begin
      started = 1'b1;
    end

    if (rst_n) begin
      if (gate.valid && gate.ready) begin
        if (expected.size() == 0) begin
          errors++;
          $error("unexpected chunk");
        end else begin
          if (gate.meta !== expected[0].meta || gate.chunk !== CHUNK_W'(expected[0].chunk) ||
              gate.value !== expected[0].value) begin
            errors++;
            $error("cycle %0d: chunk mismatch at gate %0d index %0d chunk %0d", cycles,
                   expected[0].meta.gate, expected[0].meta.index, expected[0].chunk);
          end
          void'(expected.pop_front());
          chunks_checked++;
          last_cycle = cycles;
        end
      end
      if (step.done_valid) begin
        if (step.done_tag != TAG || step.done_status != ST_OK) begin
          errors++;
          $error("done tag %0d status %0d", step.done_tag, step.done_status);
        end
        done_seen = 1'b1;
      end

      if (row.valid && row.ready) begin
        row.valid <= 1'b0;
        hold_full = 1'b0;
      end

      // Array: one group per cycle; the last group of a row waits for the hold register
      if (started && rows_sent < ROWS) begin
        if (first_cycle < 0) first_cycle = cycles;
        if (groups_done == GROUPS - 1) begin
          if (hold_full) begin
            stall_cycles++;
          end else begin
            groups_done = 0;
            show_row();
          end
        end else begin
          groups_done++;
        end
      end
    end
  end

  initial begin
    pipeline_depth = ACT_CHUNKS + u_dut.STAGES;
    void'($urandom(7));
    for (int pair = 0; pair < 8; pair++) begin
      gate_rq[pair].reserved = '0;
      gate_rq[pair].mult = 16'($urandom_range(1 << 15, (1 << 16) - 1));
      gate_rq[pair].shift = 6'(16 + 9);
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

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait (step.cmd_ready);
    step.cmd.tag = TAG;
    step.cmd.ltype = LT_GRU;
    step.cmd.cells = DIM_W'(ENGINES * CELLS);
    for (int pair = 0; pair < 8; pair++) step.cmd.gate_rq[pair] = gate_rq[pair];
    send_command = 1'b1;

    wait (done_seen);
    repeat (10) @(posedge clk);

    $display("%0d rows of %0d groups, %0d chunks checked, %0d array stall cycles", ROWS, GROUPS,
             chunks_checked, stall_cycles);
    $display("layer took %0d cycles from its first array cycle to its last chunk, limit %0d + %0d",
             last_cycle - first_cycle, ROWS * GROUPS, pipeline_depth);
    if (chunks_checked != ROWS * ACT_CHUNKS || expected.size() != 0) begin
      errors++;
      $error("%0d of %0d chunks arrived", chunks_checked, ROWS * ACT_CHUNKS);
    end
    if (last_cycle - first_cycle > ROWS * GROUPS + pipeline_depth) begin
      errors++;
      $error("the layer ran slower than the MAC array");
    end
    if (errors != 0) $fatal(1, "FAIL act_gru_rate: %0d errors", errors);
    $display("PASS act_gru_rate");
    $finish;
  end

endmodule
