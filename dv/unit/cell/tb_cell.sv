// Random steps of every layer type through bnp_cell, checked column by column and
// m_t by m_t against a model of the cell arithmetic written from the specification.
// The testbench plays the scheduler, the activation unit (gate chunks), the state
// manager (previous cell values, column sink with back-pressure) and the operand
// buffer (m_t), kills steps and resets the unit once in mid-traffic. The unit is the
// cell update of row engine ENGINE and gets the units u with u mod 2 = ENGINE.
module tb_cell;
  import bnp_pkg::*;
  import bnp_arith_pkg::*;

  parameter int ENGINE = 0;

  localparam int WATCHDOG = 2_000_000;
  localparam int MAX_CELLS = 5;
  localparam int MAX_ROWS = 4;
  localparam int MIN_RAIL = 20;

  typedef struct {
    logic [TAG_W-1:0] tag;
    bit killed;
  } outstanding_t;

  typedef struct {
    row_meta_t meta;
    int chunk;
    logic [ACT_LANES-1:0][ACT_OUT_W-1:0] value;
  } gate_chunk_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    int cell_index;
    int chunk;
    logic [ACT_LANES-1:0][CELL_W-1:0] value;
  } cstate_chunk_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    int col;
    bit wr_h;
    bit wr_out;
    bit wr_c;
    bit last;
    logic [STREAMS-1:0][W8_W-1:0] h;
    logic [STREAMS-1:0][CELL_W-1:0] c;
  } column_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    int col;
    bit last;
    logic [STREAMS-1:0][W8_W-1:0] data;
  } mt_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  bnp_step_if step ();
  bnp_gate_if gate ();
  bnp_cstate_if cstate ();
  bnp_col_if col ();
  bnp_mwr_if mwr ();

  bnp_cell #(
      .ENGINE(ENGINE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .gate(gate),
      .cstate(cstate),
      .col(col),
      .mwr(mwr)
  );

  // Settings
  int seed = 1;
  int steps = 100;
  int reset_step = 40;
  bit trace = 0;

  // Model state
  outstanding_t outstanding[$];
  gate_chunk_t gate_source[$];
  cstate_chunk_t cstate_source[$];
  column_t expected_col[$];
  mt_t expected_mt[$];
  bit gate_shown;
  bit cstate_shown;
  bit kill_on_show = 0;
  bit gate_dropped = 0;
  bit cstate_dropped = 0;
  int killed_taken = 0;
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
  int rail_high = 0;
  int rail_low = 0;
  int count_type[4];
  int columns_checked = 0;
  int mt_checked = 0;
  int late_items = 0;
  int stalls = 0;
  int kills = 0;
  int ignored_kills = 0;
  int empty_steps = 0;
  int empty_killed = 0;
  int mt_last_columns = 0;
  bit empty_pending = 0;
  logic [TAG_W-1:0] empty_pending_tag;

  // Stimulus
  function automatic longint random_sigmoid();
    unique case ($urandom_range(0, 5))
      0: return 0;
      1: return 16384;
      default: return $urandom_range(0, 16384);
    endcase
  endfunction

  function automatic longint random_tanh();
    unique case ($urandom_range(0, 5))
      0: return -16384;
      1: return 16384;
      default: return longint'($urandom_range(0, 32768)) - 16384;
    endcase
  endfunction

  function automatic longint random_cell();
    unique case ($urandom_range(0, 5))
      0: return 32767;
      1: return -32768;
      default: return longint'($urandom_range(0, 65535)) - 32768;
    endcase
  endfunction

  function automatic requant_t random_out_rq(layer_type_e ltype);
    requant_t pair;
    pair.reserved = 10'($urandom);
    if ($urandom_range(0, 4) == 0) begin
      pair.mult = 16'($urandom);
      pair.shift = 6'($urandom_range(0, SHIFT_MAX));
    end else begin
      pair.mult = 16'($urandom_range(1 << 15, (1 << 16) - 1));
      pair.shift = 6'($urandom_range(20, 25) + (ltype == LT_GRU ? 1 : 0));
    end
    return pair;
  endfunction

  // Unit counts, one often so that engine 1 has none of a phase
  function automatic int random_units(int most);
    return $urandom_range(0, 3) == 0 ? 1 : $urandom_range(1, most);
  endfunction

  // Build this engine's share of a step: the gate chunks and cell values it will be
  // fed, and the columns and m_t it must produce. Units u = ENGINE, ENGINE + 2 and so
  // on keep their global index. An m_t column is the step's last column here when the
  // engine has no projection row.
  function automatic void build_step(logic [TAG_W-1:0] tag, layer_type_e ltype, requant_t out_rq,
                                     int cells, int rows);
    bit proj_here = ltype == LT_PLSTM && rows > ENGINE;
    gate_chunk_t item;
    cstate_chunk_t previous;
    column_t column;
    mt_t mt;
    longint gates[4][STREAMS];
    longint prev_value[STREAMS];

    count_type[ltype]++;
    item.meta.tag = tag;
    previous.tag = tag;
    column.tag = tag;
    mt.tag = tag;

    if (ltype != LT_FC) begin
      for (int cell_index = ENGINE; cell_index < cells; cell_index += ENGINES) begin
        int gate_rows = ltype == LT_GRU ? 3 : 4;
        for (int stream = 0; stream < STREAMS; stream++) begin
          prev_value[stream] = random_cell();
          for (int gate_index = 0; gate_index < 4; gate_index++) begin
            bit is_tanh = ltype == LT_GRU ? gate_index == GATE_N : gate_index == GATE_G;
            gates[gate_index][stream] = is_tanh ? random_tanh() : random_sigmoid();
          end
        end
        // Previous cell values arrive as the state manager reads them
        previous.cell_index = cell_index;
        for (int chunk = 0; chunk < ACT_CHUNKS; chunk++) begin
          previous.chunk = chunk;
          for (int lane = 0; lane < ACT_LANES; lane++) begin
            previous.value[lane] = CELL_W'(prev_value[chunk*ACT_LANES+lane]);
          end
          cstate_source.push_back(previous);
        end
        for (int gate_index = 0; gate_index < gate_rows; gate_index++) begin
          item.meta.kind = RK_GATE;
          item.meta.gate = 2'(gate_index);
          item.meta.index = ROW_W'(cell_index);
          item.meta.last = cell_index + ENGINES >= cells && gate_index == gate_rows - 1;
          for (int chunk = 0; chunk < ACT_CHUNKS; chunk++) begin
            item.chunk = chunk;
            for (int lane = 0; lane < ACT_LANES; lane++) begin
              item.value[lane] = ACT_OUT_W'(gates[gate_index][chunk*ACT_LANES+lane]);
            end
            gate_source.push_back(item);
          end
        end

        // Model
        for (int stream = 0; stream < STREAMS; stream++) begin
          longint c;
          longint hq;
          if (ltype == LT_GRU) begin
            longint z = gates[GATE_Z][stream];
            c = sat_cell(rq(8 * z * prev_value[stream] + (16384 - z) * gates[GATE_N][stream], 1, 17));
            hq = c;
          end else begin
            c = sat_cell(rq(8 * gates[GATE_F][stream] * prev_value[stream] +
                            gates[GATE_I][stream] * gates[GATE_G][stream], 1, 17));
            hq = rq(gates[GATE_O][stream] * tanh(sat_act(2 * c)), 1, 14);
          end
          if (c == 32767) rail_high++;
          if (c == -32768) rail_low++;
          column.c[stream] = CELL_W'(c);
          column.h[stream] = W8_W'(sat8(rq(hq, out_rq.mult, out_rq.shift)));
        end
        column.col = cell_index;
        column.wr_c = 1'b1;
        if (ltype == LT_PLSTM) begin
          column.wr_h = 1'b0;
          column.wr_out = 1'b0;
          mt.col = cell_index;
          mt.last = cell_index + ENGINES >= cells;
          column.last = mt.last && !proj_here;
          if (column.last) mt_last_columns++;
          mt.data = column.h;
          expected_mt.push_back(mt);
        end else begin
          column.wr_h = 1'b1;
          column.wr_out = 1'b1;
          column.last = cell_index + ENGINES >= cells;
        end
        expected_col.push_back(column);
      end
    end

    // Projection and FC rows arrive as final INT8 values
    if (ltype == LT_PLSTM || ltype == LT_FC) begin
      for (int index = ENGINE; index < rows; index += ENGINES) begin
        item.meta.kind = ltype == LT_FC ? RK_FC : RK_PROJ;
        item.meta.gate = '0;
        item.meta.index = ROW_W'(index);
        item.meta.last = index + ENGINES >= rows;
        for (int chunk = 0; chunk < ACT_CHUNKS; chunk++) begin
          item.chunk = chunk;
          for (int lane = 0; lane < ACT_LANES; lane++) begin
            automatic logic [W8_W-1:0] value = W8_W'($urandom);
            item.value[lane] = ACT_OUT_W'($signed(value));
            column.h[chunk*ACT_LANES+lane] = value;
          end
          gate_source.push_back(item);
        end
        column.col = index;
        column.wr_h = ltype == LT_PLSTM;
        column.wr_out = 1'b1;
        column.wr_c = 1'b0;
        column.last = index + ENGINES >= rows;
        expected_col.push_back(column);
      end
    end
  endfunction

  function automatic void drop_tag(logic [TAG_W-1:0] tag);
    gate_chunk_t gates_left[$];
    cstate_chunk_t cells_left[$];
    column_t columns_left[$];
    mt_t mt_left[$];
    foreach (gate_source[index]) if (gate_source[index].meta.tag != tag) gates_left.push_back(gate_source[index]);
    foreach (cstate_source[index]) if (cstate_source[index].tag != tag) cells_left.push_back(cstate_source[index]);
    foreach (expected_col[index]) if (expected_col[index].tag != tag) columns_left.push_back(expected_col[index]);
    foreach (expected_mt[index]) if (expected_mt[index].tag != tag) mt_left.push_back(expected_mt[index]);
    gate_source = gates_left;
    cstate_source = cells_left;
    expected_col = columns_left;
    expected_mt = mt_left;
  endfunction

  function automatic bit tag_busy(logic [TAG_W-1:0] tag);
    foreach (outstanding[index]) if (outstanding[index].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit step_has_work(logic [TAG_W-1:0] tag);
    foreach (gate_source[index]) if (gate_source[index].meta.tag == tag) return 1'b1;
    foreach (cstate_source[index]) if (cstate_source[index].tag == tag) return 1'b1;
    foreach (expected_col[index]) if (expected_col[index].tag == tag) return 1'b1;
    foreach (expected_mt[index]) if (expected_mt[index].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycles, message);
  endfunction

  // One process plays every neighbour, sampling the cycle that ends and driving the
  // next one with nonblocking assignments
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog after %0d cycles, %0d of %0d steps finished", cycles, finished, steps);
      $fatal(1, "FAIL cell");
    end

    step.cmd_valid <= 1'b0;
    step.kill_valid <= 1'b0;

    if (reset_hold > 0) begin
      reset_hold <= reset_hold - 1;
      rst_n <= reset_hold == 1;
    end else if (rst_n) begin
      // Columns. One of a step may still leave in the cycle its kill is seen.
      if (col.valid && !col.ready) stalls++;
      if (trace && col.valid && col.ready) $display("%0d: column tag %0d col %0d", cycles, col.tag, col.col);
      if (trace && gate.valid && gate.ready) begin
        $display("%0d: gate tag %0d kind %0d gate %0d index %0d chunk %0d", cycles, gate.meta.tag,
                 gate.meta.kind, gate.meta.gate, gate.meta.index, gate.chunk);
      end
      if (trace && cstate.valid && cstate.ready) begin
        $display("%0d: cstate tag %0d cell %0d chunk %0d", cycles, cstate.tag, cstate.cell_index,
                 cstate.chunk);
      end
      if (trace && step.cmd_valid) $display("%0d: command tag %0d type %0d", cycles, step.cmd.tag, step.cmd.ltype);
      if (col.valid && col.ready) begin
        if (kill_sent && col.tag == kill_sent_tag) late_items++;
        else if (expected_col.size() == 0) fail($sformatf("unexpected column of tag %0d", col.tag));
        else begin
          automatic column_t want = expected_col.pop_front();
          if (col.tag !== want.tag || col.col !== ROW_W'(want.col) || col.wr_h !== want.wr_h ||
              col.wr_out !== want.wr_out || col.wr_c !== want.wr_c || col.last !== want.last) begin
            fail($sformatf("column header: got tag %0d col %0d h%0d o%0d c%0d last %0d, expected tag %0d col %0d h%0d o%0d c%0d last %0d",
                           col.tag, col.col, col.wr_h, col.wr_out, col.wr_c, col.last, want.tag,
                           want.col, want.wr_h, want.wr_out, want.wr_c, want.last));
          end
          for (int stream = 0; stream < STREAMS; stream++) begin
            if (((want.wr_h || want.wr_out) && col.h[stream] !== want.h[stream]) ||
                (want.wr_c && col.c[stream] !== want.c[stream])) begin
              fail($sformatf("column %0d stream %0d: got h %0d c %0d, expected h %0d c %0d", want.col,
                             stream, $signed(col.h[stream]), $signed(col.c[stream]),
                             $signed(want.h[stream]), $signed(want.c[stream])));
            end
          end
          columns_checked++;
        end
      end

      // m_t writes
      if (mwr.valid) begin
        if (kill_sent && mwr.tag == kill_sent_tag) late_items++;
        else if (expected_mt.size() == 0) fail($sformatf("unexpected m_t of tag %0d", mwr.tag));
        else begin
          automatic mt_t want = expected_mt.pop_front();
          if (mwr.tag !== want.tag || mwr.col !== COL_W'(want.col) || mwr.last !== want.last ||
              mwr.data !== want.data) begin
            fail($sformatf("m_t: got tag %0d col %0d last %0d, expected tag %0d col %0d last %0d",
                           mwr.tag, mwr.col, mwr.last, want.tag, want.col, want.last));
          end
          mt_checked++;
        end
      end

      // Gate and previous-value transfers
      // A killed chunk left on show is taken or withdrawn now, and no longer expected
      if (gate.valid && gate.ready) begin
        if (gate_dropped) killed_taken++;
        else void'(gate_source.pop_front());
        gate.valid <= 1'b0;
        gate_shown = 1'b0;
      end else if (gate_dropped) begin
        gate.valid <= 1'b0;
        gate_shown = 1'b0;
      end
      if (cstate.valid && cstate.ready) begin
        if (cstate_dropped) killed_taken++;
        else void'(cstate_source.pop_front());
        cstate.valid <= 1'b0;
        cstate_shown = 1'b0;
      end else if (cstate_dropped) begin
        cstate.valid <= 1'b0;
        cstate_shown = 1'b0;
      end
      gate_dropped = 1'b0;
      cstate_dropped = 1'b0;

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
            if (step.done_status == ST_ABORTED) aborted++;
          end else if (outstanding[0].killed) begin
            if (step.done_status != ST_ABORTED) fail("killed step not reported aborted");
            aborted++;
          end else begin
            if (step.done_status != ST_OK) begin
              fail($sformatf("step %0d reported with status %0d, expected OK", step.done_tag,
                             step.done_status));
            end
            if (step_has_work(step.done_tag)) fail("step reported before its last column");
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
          // With +kill_on_show a killed chunk stays on show in the kill cycle, as the
          // activation unit and the state manager present it, and may be taken then
          if (gate_shown && gate.meta.tag == kill_sent_tag) begin
            if (kill_on_show) begin
              gate_dropped = 1'b1;
            end else begin
              gate.valid <= 1'b0;
              gate_shown = 1'b0;
            end
          end
          if (cstate_shown && cstate.tag == kill_sent_tag) begin
            if (kill_on_show) begin
              cstate_dropped = 1'b1;
            end else begin
              cstate.valid <= 1'b0;
              cstate_shown = 1'b0;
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

      // Next gate chunk and previous value, after random gaps
      if (!gate_shown && gate_source.size() != 0 && $urandom_range(0, 3) != 0) begin
        gate.valid <= 1'b1;
        gate.meta <= gate_source[0].meta;
        gate.chunk <= CHUNK_W'(gate_source[0].chunk);
        gate.value <= gate_source[0].value;
        gate_shown = 1'b1;
      end
      if (!cstate_shown && cstate_source.size() != 0 && $urandom_range(0, 3) != 0) begin
        cstate.valid <= 1'b1;
        cstate.tag <= cstate_source[0].tag;
        cstate.cell_index <= COL_W'(cstate_source[0].cell_index);
        cstate.chunk <= CHUNK_W'(cstate_source[0].chunk);
        cstate.value <= cstate_source[0].value;
        cstate_shown = 1'b1;
      end

      // New command
      if (step.cmd_ready && outstanding.size() < 2 && issued < steps &&
          !(issued == reset_step && !reset_done) && $urandom_range(0, 3) == 0) begin
        automatic logic [TAG_W-1:0] tag;
        automatic layer_type_e ltype = layer_type_e'($urandom_range(0, 3));
        automatic requant_t out_rq = random_out_rq(ltype);
        // FC rows are its cells; a projected LSTM has cells and projection rows
        automatic int rows = random_units(MAX_ROWS);
        automatic int cells = ltype == LT_FC ? rows : random_units(MAX_CELLS);
        automatic bit empty = cells <= ENGINE && (ltype != LT_PLSTM || rows <= ENGINE);
        // The scheduler never reuses a tag in the cycle it kills that tag
        do tag = TAG_W'($urandom); while (tag_busy(tag) || (kill_sent && tag == kill_sent_tag));
        step.cmd_valid <= 1'b1;
        step.cmd.tag <= tag;
        step.cmd.ltype <= ltype;
        step.cmd.out_rq <= out_rq;
        step.cmd.gate_rq <= {8{32'($urandom)}};
        step.cmd.fc_act <= fc_act_e'($urandom);
        step.cmd.cells <= DIM_W'(cells);
        step.cmd.proj <= ltype == LT_PLSTM ? DIM_W'(rows) : '0;
        outstanding.push_back('{tag: tag, killed: 1'b0});
        build_step(tag, ltype, out_rq, cells, rows);
        issued++;
        // Now and then a step without a unit here is killed in its command cycle or the
        // next one, before it can be reported
        if (empty) begin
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

      col.ready <= $urandom_range(0, 99) < ready_percent;

      // Reset in mid-traffic, once
      if (issued == reset_step && !reset_done && (gate_shown || outstanding.size() == 0) &&
          cycles % 7 == 0) begin
        $display("cycle %0d: reset with %0d steps outstanding", cycles, outstanding.size());
        reset_done = 1'b1;
        rst_n <= 1'b0;
        reset_hold <= 4;
        outstanding.delete();
        gate_source.delete();
        cstate_source.delete();
        expected_col.delete();
        expected_mt.delete();
        gate.valid <= 1'b0;
        cstate.valid <= 1'b0;
        gate_shown = 1'b0;
        cstate_shown = 1'b0;
        gate_dropped = 1'b0;
        cstate_dropped = 1'b0;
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
    trace = $test$plusargs("trace");
    kill_on_show = $test$plusargs("kill_on_show");
    void'($urandom(seed));
    $display("seed %0d, %0d steps, ACT_LANES %0d, ACT_CHUNKS %0d", seed, steps, ACT_LANES, ACT_CHUNKS);
    for (int ltype = 0; ltype < 4; ltype++) count_type[ltype] = 0;

    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    gate.valid = 1'b0;
    gate.meta = '0;
    gate.chunk = '0;
    gate.value = '0;
    cstate.valid = 1'b0;
    cstate.tag = '0;
    cstate.cell_index = '0;
    cstate.chunk = '0;
    cstate.value = '0;
    col.ready = 1'b1;
    gate_shown = 1'b0;
    cstate_shown = 1'b0;

    wait (issued >= steps / 4);
    ready_percent = 60;
    wait (issued >= steps / 2);
    ready_percent = 20;
    kill_permille = 8;
    wait (issued >= 3 * steps / 4);
    ready_percent = 80;
    kill_permille = 2;
    wait (issued >= steps && outstanding.size() == 0);
    repeat (50) @(posedge clk);

    $display("%0d steps finished (%0d aborted), %0d columns and %0d m_t checked, %0d stalled cycles",
             finished, aborted, columns_checked, mt_checked, stalls);
    $display("steps: LSTM %0d, PLSTM %0d, GRU %0d, FC %0d; c at +rail %0d, -rail %0d",
             count_type[LT_LSTM], count_type[LT_PLSTM], count_type[LT_GRU], count_type[LT_FC],
             rail_high, rail_low);
    $display("kills %0d, ignored kills %0d, items leaving in a kill cycle %0d", kills,
             ignored_kills, late_items);
    if (expected_col.size() != 0 || expected_mt.size() != 0) begin
      fail($sformatf("%0d columns and %0d m_t never arrived", expected_col.size(), expected_mt.size()));
    end
    if (!reset_done) fail("the reset in mid-traffic never happened");
    if (rail_high < MIN_RAIL || rail_low < MIN_RAIL) fail("c reached a rail too rarely");
    if (kills == 0 || stalls == 0 || mt_checked == 0) fail("stimulus missed kills, stalls or m_t");
    $display("engine %0d: %0d steps without a unit here (%0d killed early), %0d m_t columns last of their step",
             ENGINE, empty_steps, empty_killed, mt_last_columns);
    if (ENGINE > 0 && (empty_steps == 0 || empty_killed == 0 || mt_last_columns == 0)) begin
      fail("no step without a unit here, none killed, or no m_t column last of its step");
    end
    if (kill_on_show) begin
      $display("%0d killed chunks and previous values taken in their kill cycle", killed_taken);
      if (killed_taken == 0) fail("no killed chunk was taken in its kill cycle");
    end
    for (int ltype = 0; ltype < 4; ltype++) if (count_type[ltype] == 0) fail("a layer type was never used");
    if (errors != 0) $fatal(1, "FAIL cell: %0d errors", errors);
    $display("PASS cell");
    $finish;
  end

endmodule
