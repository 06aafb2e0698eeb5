// MAC array bench: random groups, operand-buffer model, row sink checked against sums from the spec.
// The array is row engine ENGINE, and each step gives it only the units u with u mod 2 = ENGINE.
module mac_bench
  import bnp_pkg::*;
#(
    parameter string NAME = "mac",
    parameter int ENGINE = 0
);

  localparam int MAX_STEPS = 512;

  typedef logic [STREAMS-1:0][ACC_W-1:0] accs_t;
  typedef logic [STREAMS-1:0][W8_W-1:0] column_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  bnp_step_if step ();
  bnp_wgrp_if grp ();
  bnp_opread_if rd ();
  bnp_row_if row ();

  bnp_mac #(
      .ENGINE(ENGINE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .grp(grp),
      .rd(rd),
      .row(row)
  );

  // Operand halves, fixed for the whole run
  column_t opmem[2][LANES][BANK_DEPTH];

  // Steps
  wgroup_t groups[$];
  row_meta_t exp_meta[$];
  accs_t exp_x[$];
  accs_t exp_h[$];
  int st_group_start[MAX_STEPS];
  int st_group_count[MAX_STEPS];
  int st_gate_groups[MAX_STEPS];
  int st_row_start[MAX_STEPS];
  int st_row_count[MAX_STEPS];
  int st_rows_got[MAX_STEPS];
  int st_groups_sent[MAX_STEPS];
  bit st_plstm[MAX_STEPS];
  layer_type_e st_ltype[MAX_STEPS];
  int st_cells[MAX_STEPS];
  int st_proj[MAX_STEPS];
  bit st_gate_units[MAX_STEPS];
  bit st_proj_units[MAX_STEPS];
  bit st_kill_early[MAX_STEPS];
  bit st_gate_half[MAX_STEPS];
  bit st_killed[MAX_STEPS];
  bit st_kill_seen[MAX_STEPS];
  bit st_kill_plan[MAX_STEPS];
  int st_kill_after[MAX_STEPS];
  bit st_gate_ended[MAX_STEPS];
  bit st_proj_ended[MAX_STEPS];
  longint st_kill_cycle[MAX_STEPS];
  logic [TAG_W-1:0] st_tag[MAX_STEPS];

  int tag_step[STEP_TAGS];
  int order[$];
  int errors = 0;
  int steps_built = 0;
  int steps_checked = 0;
  int rows_checked = 0;
  int saturations = 0;
  int killed_steps = 0;
  int empty_steps = 0;
  int empty_killed = 0;
  int gate_skipped = 0;
  int proj_skipped = 0;
  int sink_pct = 100;
  // Sink like the activation unit: ready is a flop, low for ACT_CHUNKS - 1 cycles after
  // each row it takes while it issues the row's chunks
  bit sink_act = 1'b0;
  int sink_busy = 0;
  int reads_at_kill = 0;
  int source_pct = 100;
  longint cycle = 0;
  int seed = 1;

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic logic [ACC_W-1:0] sat32(input longint value);
    if (value > longint'(32'h7fff_ffff)) return 32'h7fff_ffff;
    if (value < -longint'(64'h8000_0000)) return 32'h8000_0000;
    return value[ACC_W-1:0];
  endfunction

  // Rows of one unit: four LSTM gates, three GRU gates, or one FC or projection row
  function automatic int unit_rows(input bit proj, input layer_type_e ltype);
    if (proj || ltype == LT_FC) return 1;
    return (ltype == LT_GRU) ? 3 : 4;
  endfunction

  // This engine's rows of one matrix, random, with the sums each row must give
  function automatic void build_rows(input int sid, input bit proj, input layer_type_e ltype,
                                     input int units, input bit half, input int fixed_gpr);
    int per_unit = unit_rows(proj, ltype);
    int rows = 0;
    int first = ENGINE;
    for (int u = ENGINE; u < units; u += ENGINES) rows += per_unit;
    for (int r = 0; r < rows; r++) begin
      int gpr = (fixed_gpr > 0) ? fixed_gpr : $urandom_range(1, 6);
      int xg = proj ? gpr : $urandom_range(0, gpr);
      longint sum_x[STREAMS];
      longint sum_h[STREAMS];
      logic [ACC_W-1:0] bx, bh;
      row_meta_t meta;
      accs_t ax, ah;

      meta = '0;
      meta.kind = proj ? RK_PROJ : ((ltype == LT_FC) ? RK_FC : RK_GATE);
      meta.gate = (meta.kind == RK_GATE) ? 2'(r % per_unit) : 2'd0;
      meta.index = ROW_W'(first + ENGINES * (r / per_unit));
      meta.last = (r == rows - 1);
      bx = $urandom();
      bh = $urandom();
      // Biases near the limits so that some rows saturate
      case ($urandom_range(
          0, 5
      ))
        0: bx = 32'h7fff_ffff - ACC_W'($urandom_range(0, 300000));
        1: bx = 32'h8000_0000 + ACC_W'($urandom_range(0, 300000));
        2: bh = 32'h7fff_ffff - ACC_W'($urandom_range(0, 300000));
        3: bh = 32'h8000_0000 + ACC_W'($urandom_range(0, 300000));
        default: ;
      endcase
      for (int s = 0; s < STREAMS; s++) begin
        sum_x[s] = 0;
        sum_h[s] = 0;
      end
      for (int g = 0; g < gpr; g++) begin
        wgroup_t grp_item;
        grp_item = '0;
        grp_item.phase = proj ? PH_PROJ : PH_GATE;
        grp_item.part = (g < xg) ? PART_X : PART_H;
        grp_item.sor = (g == 0);
        grp_item.eor = (g == gpr - 1);
        grp_item.row = meta;
        for (int j = 0; j < LANES; j++) begin
          grp_item.weight[j] = W8_W'($urandom());
          if ($urandom_range(0, 9) == 0) grp_item.weight[j] = 8'h80;
          grp_item.offset[j] = OFFSET_W'($urandom_range(0, BANK_DEPTH - 1));
          for (int s = 0; s < STREAMS; s++) begin
            longint p;
            p = longint'($signed(grp_item.weight[j])) *
                longint'($signed(opmem[half][j][grp_item.offset[j]][s]));
            if (g < xg) sum_x[s] += p;
            else sum_h[s] += p;
          end
        end
        if (grp_item.eor) begin
          grp_item.bias_x = bx;
          grp_item.bias_h = bh;
        end
        groups.push_back(grp_item);
      end
      for (int s = 0; s < STREAMS; s++) begin
        longint vx, vh;
        vx = sum_x[s] + longint'($signed(bx));
        vh = sum_h[s] + longint'($signed(bh));
        ax[s] = sat32(vx);
        ah[s] = sat32(vh);
        if (longint'($signed(ax[s])) != vx || longint'($signed(ah[s])) != vh) saturations++;
      end
      exp_meta.push_back(meta);
      exp_x.push_back(ax);
      exp_h.push_back(ah);
    end
  endfunction

  // Unit counts: small and odd ones often, a single unit leaves engine 1 without any
  function automatic int random_units(input int most);
    case ($urandom_range(0, 9))
      0, 1: return 1;
      2: return 2;
      3: return 3;
      default: return $urandom_range(1, most);
    endcase
  endfunction

  // A step of the given type and counts; cells = 0 picks a random one
  function automatic void build_step(input int sid, input bit kill, input int fixed_gpr,
                                     input layer_type_e shape_ltype = LT_LSTM,
                                     input int shape_cells = 0, input int shape_proj = 0);
    layer_type_e ltype;
    int cells;
    int proj;
    if (fixed_gpr > 0) begin
      ltype = LT_LSTM;
      cells = 32;
      proj  = 0;
    end else if (shape_cells > 0) begin
      ltype = shape_ltype;
      cells = shape_cells;
      proj  = shape_proj;
    end else begin
      ltype = layer_type_e'($urandom_range(0, 3));
      cells = random_units((ltype == LT_FC) ? 24 : 12);
      proj  = (ltype == LT_PLSTM) ? random_units(10) : 0;
    end
    st_ltype[sid] = ltype;
    st_cells[sid] = cells;
    st_proj[sid] = proj;
    st_gate_units[sid] = cells > ENGINE;
    st_proj_units[sid] = (ltype == LT_PLSTM) && (proj > ENGINE);
    st_plstm[sid] = (ltype == LT_PLSTM);
    st_gate_half[sid] = 1'($urandom());
    st_group_start[sid] = groups.size();
    st_row_start[sid] = exp_meta.size();
    build_rows(sid, 1'b0, ltype, cells, st_gate_half[sid], fixed_gpr);
    st_gate_groups[sid] = groups.size() - st_group_start[sid];
    if (ltype == LT_PLSTM) build_rows(sid, 1'b1, ltype, proj, !st_gate_half[sid], 0);
    st_group_count[sid] = groups.size() - st_group_start[sid];
    st_row_count[sid] = exp_meta.size() - st_row_start[sid];
    st_rows_got[sid] = 0;
    st_groups_sent[sid] = 0;
    st_killed[sid] = 1'b0;
    st_kill_seen[sid] = 1'b0;
    st_kill_plan[sid] = kill;
    st_kill_early[sid] = 1'b0;
    st_kill_after[sid] = (st_group_count[sid] > 0) ? $urandom_range(1, st_group_count[sid]) : 0;
    st_gate_ended[sid] = 1'b0;
    st_proj_ended[sid] = 1'b0;
  endfunction

  function automatic void add_shape(input layer_type_e ltype, input int cells, input int proj,
                                    input bit kill);
    build_step(steps_built, kill, 0, ltype, cells, proj);
    steps_built++;
  endfunction

  // Row sink
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && row.valid && row.ready) begin
      int sid;
      int index;
      sid = tag_step[row.meta.tag];
      if (sid < 0) begin
        fail($sformatf("row with tag %0d of no step in flight", row.meta.tag));
      end else if (st_rows_got[sid] >= st_row_count[sid]) begin
        fail($sformatf("step %0d: more rows than its %0d", sid, st_row_count[sid]));
      end else begin
        row_meta_t want;
        index = st_row_start[sid] + st_rows_got[sid];
        want = exp_meta[index];
        want.tag = st_tag[sid];
        if (st_killed[sid] && cycle > st_kill_cycle[sid] + 2) begin
          fail($sformatf("step %0d: row after its kill", sid));
        end
        if (row.meta !== want) begin
          fail($sformatf(
               "step %0d row %0d: meta %p, expected %p", sid, st_rows_got[sid], row.meta, want));
        end
        for (int s = 0; s < STREAMS; s++) begin
          if (row.acc_x[s] !== exp_x[index][s] || row.acc_h[s] !== exp_h[index][s]) begin
            fail($sformatf(
                 "step %0d row %0d stream %0d: x %h h %h, expected x %h h %h",
                 sid,
                 st_rows_got[sid],
                 s,
                 row.acc_x[s],
                 row.acc_h[s],
                 exp_x[index][s],
                 exp_h[index][s]
                 ));
            break;
          end
        end
        st_rows_got[sid]++;
        rows_checked++;
      end
    end
    if (sink_act) begin
      if (row.valid && row.ready) sink_busy = ACT_CHUNKS - 1;
      else if (sink_busy > 0) sink_busy--;
      row.ready <= (sink_busy == 0) && ($urandom_range(0, 99) < sink_pct);
    end else begin
      row.ready <= ($urandom_range(0, 99) < sink_pct);
    end
    // Reads that go out in the cycle of their step's kill
    if (rst_n && rd.rd_valid && step.kill_valid && rd.end_tag == step.kill_tag) reads_at_kill++;
  end

  // Done reports in command order
  always @(posedge clk) begin
    if (rst_n && step.done_valid) begin
      int sid;
      if (order.size() == 0) begin
        fail("done with no step in flight");
      end else begin
        sid = order.pop_front();
        if (step.done_tag != st_tag[sid])
          fail($sformatf("done tag %0d for step %0d", step.done_tag, sid));
        if (st_group_count[sid] == 0) empty_steps++;
        if (st_killed[sid] && st_kill_early[sid]) begin
          if (step.done_status != ST_ABORTED) begin
            fail($sformatf("step %0d killed before it could finish reported %s", sid,
                           step.done_status.name()));
          end
          killed_steps++;
          empty_killed++;
        end else if (st_killed[sid]) begin
          if (step.done_status != ST_ABORTED &&
              !(step.done_status == ST_OK && st_rows_got[sid] == st_row_count[sid])) begin
            fail($sformatf("killed step %0d reported %s", sid, step.done_status.name()));
          end
          killed_steps++;
        end else if (step.done_status != ST_OK) begin
          fail($sformatf("step %0d reported %s", sid, step.done_status.name()));
        end else if (st_rows_got[sid] != st_row_count[sid]) begin
          fail($sformatf(
               "step %0d done after %0d of %0d rows", sid, st_rows_got[sid], st_row_count[sid]));
        end
        tag_step[step.done_tag] = -1;
        steps_checked++;
      end
    end
  end

  // Operand buffer: running step's halves, read data two cycles after the read. Like
  // bnp_opbuf it registers a kill and drops the killed step's ready a cycle later.
  int run_step;
  int run_wait;
  logic read_v;
  logic read_half;
  logic [LANES-1:0][OFFSET_W-1:0] read_offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd.gate_ready <= 1'b0;
      rd.proj_ready <= 1'b0;
      read_v <= 1'b0;
      run_step = -1;
      run_wait = 0;
    end else begin
      // Read checks and data
      if (rd.rd_valid) begin
        if (!(rd.gate_ready && rd.rd_half == rd.gate_half) &&
            !(rd.proj_ready && rd.rd_half == rd.proj_half)) begin
          fail("operand read without a matching ready half");
        end
      end
      if (step.kill_valid && tag_step[step.kill_tag] >= 0) begin
        st_kill_seen[tag_step[step.kill_tag]] = 1'b1;
      end
      read_v <= rd.rd_valid;
      read_half <= rd.rd_half;
      read_offset <= rd.rd_offset;
      for (int j = 0; j < LANES; j++) begin
        rd.rd_data[j] <= read_v ? opmem[read_half][j][read_offset[j]] :
            {(STREAMS / 4) {$urandom()}};
      end

      // Phase ends
      if (rd.gate_end || rd.proj_end) begin
        if (run_step < 0 || rd.end_tag != st_tag[run_step]) begin
          fail("phase end for a step that is not running");
        end else if (rd.gate_end) begin
          if (!rd.rd_valid || !rd.gate_ready || st_gate_ended[run_step]) fail("bad gate_end");
          if (!st_gate_units[run_step]) fail("gate_end of a step without a unit here");
          st_gate_ended[run_step] = 1'b1;
          rd.gate_ready <= 1'b0;
          if (st_proj_units[run_step]) run_wait = $urandom_range(0, 40);
        end else begin
          if (!rd.rd_valid || !rd.proj_ready || st_proj_ended[run_step]) fail("bad proj_end");
          if (!st_proj_units[run_step]) fail("proj_end of a step without a projection row here");
          st_proj_ended[run_step] = 1'b1;
          rd.proj_ready <= 1'b0;
        end
      end

      // Next running step, in command order, once the previous one ended or was killed.
      // A phase without a unit of this engine ends as soon as it starts, as the other
      // engine's reads would keep the half.
      if (run_step >= 0 && !st_gate_units[run_step] && !st_gate_ended[run_step] &&
          !st_kill_seen[run_step]) begin
        st_gate_ended[run_step] = 1'b1;
        rd.gate_ready <= 1'b0;
        run_wait = $urandom_range(0, 10);
        gate_skipped++;
      end
      if (run_step >= 0) begin
        if (st_kill_seen[run_step] || (st_proj_units[run_step] ? st_proj_ended[run_step] :
                                       st_gate_ended[run_step])) begin
          if (st_plstm[run_step] && !st_proj_units[run_step] && !st_kill_seen[run_step]) begin
            proj_skipped++;
          end
          rd.gate_ready <= 1'b0;
          rd.proj_ready <= 1'b0;
          run_step = -1;
          run_wait = $urandom_range(0, 20);
        end else if (st_gate_ended[run_step] && !rd.proj_ready && !rd.proj_end) begin
          if (run_wait > 0) run_wait--;
          else begin
            rd.proj_ready <= 1'b1;
            rd.proj_tag   <= st_tag[run_step];
            rd.proj_half  <= !st_gate_half[run_step];
          end
        end
      end
      if (run_step < 0) begin
        foreach (order[i]) begin
          int sid;
          sid = order[i];
          if (run_step < 0 && !st_killed[sid] && !st_gate_ended[sid]) begin
            if (run_wait > 0) run_wait--;
            else begin
              run_step = sid;
              rd.gate_ready <= 1'b1;
              rd.gate_tag   <= st_tag[sid];
              rd.gate_half  <= st_gate_half[sid];
            end
            break;
          end
        end
      end
    end
  end

  // Group source in command order, killing the marked steps part way
  int src_step;
  int shown_step;
  always @(posedge clk) begin
    step.kill_valid <= 1'b0;
    if (!rst_n) begin
      grp.valid <= 1'b0;
      src_step   = -1;
      shown_step = -1;
    end else begin
      if (grp.valid && grp.ready) st_groups_sent[shown_step]++;
      if (src_step >= 0 && st_kill_plan[src_step] && !st_killed[src_step] &&
          st_groups_sent[src_step] >= st_kill_after[src_step] &&
          tag_step[st_tag[src_step]] == src_step) begin
        step.kill_valid <= 1'b1;
        step.kill_tag   <= st_tag[src_step];
        st_killed[src_step] = 1'b1;
        st_kill_cycle[src_step] = cycle;
      end
      if (src_step >= 0 && (st_killed[src_step] ||
                            st_groups_sent[src_step] == st_group_count[src_step])) begin
        src_step = -1;
      end
      if (src_step < 0) begin
        foreach (order[i]) begin
          if (src_step < 0 && st_groups_sent[order[i]] == 0 && !st_killed[order[i]] &&
              st_group_count[order[i]] != 0) begin
            src_step = order[i];
          end
        end
      end
      if (!grp.valid || grp.ready || st_killed[shown_step]) begin
        if (src_step >= 0 && $urandom_range(0, 99) < source_pct) begin
          wgroup_t item;
          item = groups[st_group_start[src_step]+st_groups_sent[src_step]];
          item.tag = st_tag[src_step];
          item.row.tag = st_tag[src_step];
          grp.valid <= 1'b1;
          grp.group <= item;
          shown_step = src_step;
        end else begin
          grp.valid <= 1'b0;
        end
      end
    end
  end

  // Operand reads of the throughput step: rows of 8 groups, then rows as short as the
  // activation unit can take at full rate (one row per ACT_CHUNKS cycles)
  localparam int PERF_GROUPS = 8;
  localparam int PERF_SHORT = ACT_CHUNKS;
  int perf_first = -1;
  int perf_step = -1;
  int perf_groups = 0;
  longint perf_start = 0;
  longint perf_last = 0;
  always @(posedge clk) begin
    if (rst_n && rd.rd_valid && rd.gate_ready && perf_step >= 0 &&
        rd.gate_tag == st_tag[perf_step] && tag_step[rd.gate_tag] == perf_step) begin
      if (perf_groups == 0) perf_start = cycle;
      perf_last = cycle;
      perf_groups++;
    end
  end

  // Scheduler side
  task automatic issue_step(input int sid);
    int tag = -1;
    while (tag < 0) begin
      @(negedge clk);
      for (int t = 0; t < STEP_TAGS; t++) begin
        if (tag < 0 && tag_step[(sid+t)%STEP_TAGS] < 0) tag = (sid + t) % STEP_TAGS;
      end
      if (!step.cmd_ready) tag = -1;
    end
    st_tag[sid]   = TAG_W'(tag);
    tag_step[tag] = sid;
    order.push_back(sid);
    step.cmd = '0;
    step.cmd.tag = TAG_W'(tag);
    step.cmd.ltype = st_ltype[sid];
    step.cmd.cells = DIM_W'(st_cells[sid]);
    step.cmd.proj = DIM_W'(st_proj[sid]);
    step.cmd_valid = 1'b1;
    // A step without groups here is killed in its command cycle or the one after, before
    // it can be reported, unless the group source's kill already holds the bus
    if (st_kill_plan[sid] && st_group_count[sid] == 0 && $urandom_range(0, 1) == 0 &&
        !step.kill_valid) begin
      kill_now(sid);
    end
    @(negedge clk);
    step.cmd_valid = 1'b0;
    if (st_kill_plan[sid] && st_group_count[sid] == 0 && !st_killed[sid] && !step.kill_valid) begin
      kill_now(sid);
    end
  endtask

  // Kill from the scheduler side for the cycle ahead; the group source clears it at the edge
  task automatic kill_now(input int sid);
    step.kill_valid = 1'b1;
    step.kill_tag = st_tag[sid];
    st_killed[sid] = 1'b1;
    st_kill_early[sid] = 1'b1;
    st_kill_cycle[sid] = cycle;
  endtask

  initial begin
    int steps;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    steps = 60;
    void'($value$plusargs("steps=%d", steps));
    for (int t = 0; t < STEP_TAGS; t++) tag_step[t] = -1;
    for (int h = 0; h < 2; h++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int e = 0; e < BANK_DEPTH; e++) begin
          for (int s = 0; s < STREAMS; s++) opmem[h][j][e][s] = W8_W'($urandom());
          if ($urandom_range(0, 7) == 0) opmem[h][j][e] = {STREAMS{8'h80}};
        end
      end
    end
    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    rd.proj_tag = '0;
    rd.gate_tag = '0;
    rd.gate_half = 1'b0;
    rd.proj_half = 1'b0;
    row.ready = 1'b1;
    grp.valid = 1'b0;

    // Steps 0 and 1 for the reset
    for (int sid = 0; sid < 2; sid++) begin
      build_step(sid, 1'b0, 0);
      steps_built++;
    end
    // Edge shapes: single units, odd counts, one-row projections and FC layers, and
    // kills of steps that engine 1 has no unit of
    add_shape(LT_LSTM, 1, 0, 1'b0);
    add_shape(LT_GRU, 1, 0, 1'b0);
    add_shape(LT_FC, 1, 0, 1'b0);
    add_shape(LT_FC, 3, 0, 1'b0);
    add_shape(LT_PLSTM, 1, 1, 1'b0);
    add_shape(LT_PLSTM, 3, 1, 1'b0);
    add_shape(LT_PLSTM, 1, 4, 1'b0);
    add_shape(LT_PLSTM, 2, 3, 1'b0);
    add_shape(LT_LSTM, 17, 0, 1'b0);
    add_shape(LT_GRU, 3, 0, 1'b0);
    add_shape(LT_PLSTM, 1, 1, 1'b1);
    add_shape(LT_FC, 1, 0, 1'b1);
    add_shape(LT_GRU, 1, 0, 1'b1);
    add_shape(LT_FC, 3, 0, 1'b1);
    while (steps_built < steps + 2) begin
      build_step(steps_built, ($urandom_range(0, 5) == 0), 0);
      steps_built++;
    end
    // Throughput steps, with a sink that takes a row whenever the activation unit can
    perf_first = steps_built;
    build_step(steps_built, 1'b0, PERF_GROUPS);
    steps_built++;
    build_step(steps_built, 1'b0, PERF_SHORT);
    steps_built++;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic, then the same two steps again
    issue_step(0);
    issue_step(1);
    while (st_rows_got[0] < st_row_count[0] / 2 && order.size() != 0) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    order.delete();
    for (int t = 0; t < STEP_TAGS; t++) tag_step[t] = -1;
    for (int sid = 0; sid < 2; sid++) begin
      st_rows_got[sid] = 0;
      st_groups_sent[sid] = 0;
      st_gate_ended[sid] = 1'b0;
      st_proj_ended[sid] = 1'b0;
    end
    rst_n = 1'b1;

    for (int sid = 0; sid < perf_first; sid++) begin
      sink_act = (sid % 8) >= 4;
      case (sid % 4)
        0: begin
          sink_pct   = 100;
          source_pct = 100;
        end
        1: begin
          sink_pct   = 50;
          source_pct = 90;
        end
        2: begin
          sink_pct   = 20;
          source_pct = 100;
        end
        default: begin
          sink_pct   = 90;
          source_pct = 60;
        end
      endcase
      issue_step(sid);
    end
    while (order.size() != 0) @(negedge clk);
    sink_pct = 100;
    sink_act = 1'b1;
    source_pct = 100;
    for (int sid = perf_first; sid < steps_built; sid++) begin
      int gpr;
      gpr = (sid == perf_first) ? PERF_GROUPS : PERF_SHORT;
      perf_step = sid;
      perf_groups = 0;
      issue_step(sid);
      while (order.size() != 0) @(negedge clk);
      repeat (50) @(negedge clk);
      if (perf_groups != st_group_count[sid]) fail("throughput step incomplete");
      else if (real'(perf_groups) / real'(perf_last - perf_start + 1) < 0.95) begin
        fail($sformatf("%0d groups in rows of %0d took %0d cycles", perf_groups, gpr,
                       perf_last - perf_start + 1));
      end
      $display("%s: throughput step %0d groups in rows of %0d in %0d cycles", NAME, perf_groups,
               gpr, perf_last - perf_start + 1);
    end
    perf_step = -1;
    $display("%s: %0d reads in the cycle of their step's kill", NAME, reads_at_kill);

    if (grp.valid || row.valid) fail("traffic left at the end");
    if (saturations == 0) fail("no row saturated");
    if (killed_steps == 0) fail("no step was killed");
    if (ENGINE > 0 && (empty_steps == 0 || empty_killed == 0 || gate_skipped == 0)) begin
      fail("no step without a unit here, or none killed, or no gate phase skipped");
    end
    if (proj_skipped == 0 && ENGINE > 0) fail("no projected step without a projection row here");
    $display("%s: engine %0d, %0d steps without groups here (%0d killed early), %0d gate and %0d projection phases without a unit here",
             NAME, ENGINE, empty_steps, empty_killed, gate_skipped, proj_skipped);
    $display(
        "%s: %0d steps, %0d rows checked, %0d saturated, %0d killed, %0d cycles, LANES %0d STREAMS %0d",
        NAME, steps_checked, rows_checked, saturations, killed_steps, cycle, LANES, STREAMS);
    if (errors != 0) $fatal(1, "FAIL %s with %0d errors", NAME, errors);
    $display("PASS %s", NAME);
    $finish;
  end

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "FAIL %s watchdog", NAME);
  end

endmodule
