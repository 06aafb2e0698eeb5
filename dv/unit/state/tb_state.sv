// State manager unit test with memory, scheduler, and per-engine column source and
// cell-record sink models
module tb_state;
  import bnp_pkg::*;

  localparam int WATCHDOG = 4_000_000;
  localparam int MAX_STEPS = 1024;
  localparam int BEAT_STREAMS = (STREAMS < 32) ? STREAMS : 32;
  localparam int SKIP_CELLS = 32;

  typedef struct {
    int id;
    logic [TAG_W-1:0] tag;
    layer_type_e ltype;
    int cells;
    int proj;
    longint h_addr;
    longint out_addr;
    longint c_addr;
    logic [STREAMS-1:0] active_mask;
    logic [STREAMS-1:0] zero_mask;
    int kill_at;
    longint sent;
    longint killed;
    longint first_err;
    status_e err_status;
    longint done;
    int cells_seen;
    int rec_seen[ENGINES];
    int cols_sent;
    int writes_open;
    int records;
    longint served;
    int late_writes;
    bit take_kill;
    longint kill_due;
    int merged;
    int merge_unit;
    bit merge_proj;
    int next_record[3];
  } step_t;

  typedef struct {
    int step_id;
    longint addr;
    int beats;
    longint due;
    dma_err_e err;
  } mem_req_t;

  typedef struct {
    int step_id;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit written;
  } record_t;

  typedef struct {
    int id;
    int number;
    bit wr_h;
    bit wr_out;
    bit wr_c;
  } col_t;

  col_t pending_col[ENGINES];
  logic [STREAMS-1:0][W8_W-1:0] pending_h[ENGINES];
  logic [STREAMS-1:0][CELL_W-1:0] pending_c[ENGINES];

  int cs_queue[ENGINES][$];
  int cs_chunk[ENGINES];
  int col_queue[ENGINES][$];
  int col_unit[ENGINES];
  bit col_proj[ENGINES];


  // New steps reach the column source and the cell-record sink through a nonblocking
  // handoff, so both see a step one edge after the scheduler model posts it, whichever
  // always block the simulator runs first.
  bit posted_valid;
  int posted_step;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  bnp_step_if step ();
  bnp_dma_rd_if st_rd ();
  bnp_dma_wr_if st_wr ();
  bnp_cstate_if cstate[ENGINES] ();
  bnp_col_if col[ENGINES] ();

  bnp_state u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .st_rd(st_rd),
      .st_wr(st_wr),
      .cstate(cstate),
      .col(col)
  );

  always #5 clk = ~clk;

  // Run knobs
  int seed;
  int ready_pct;
  int beat_pct;
  int lat_min;
  int lat_max;
  int rd_err_pct;
  int wr_err_pct;
  int kill_pct;
  int col_pct[ENGINES];
  int sink_pct[ENGINES];
  bit big_steps;
  bit take_kills;
  bit skip_steps;
  bit wr_hold;

  // Scoreboard
  step_t steps[MAX_STEPS];
  int step_count;
  int done_count;
  int sched_queue[$];
  logic [3:0] tag_busy;
  record_t records[longint];
  mem_req_t rd_queue[$];
  int errors;
  int chunks_checked;
  int beats_checked;
  int full_bursts;
  int ok_steps;
  int aborted_steps;
  int failed_steps;
  int take_kills_seen;
  int taken_step[longint];
  bit odd_steps;
  layer_type_e big_type;
  int single_steps;
  int lone_steps;
  int odd_ok_steps;
  int held_cycles[ENGINES];
  int kills_apart;
  int records_dealt[ENGINES];
  int merges_checked;
  int merges_held[ENGINES];
  int merges_ahead;

  // Columns each engine sent, by step, phase and unit, for the merge check
  logic [STREAMS-1:0][W8_W-1:0] sent_h[longint];

  function automatic longint column_key(int id, bit proj, int unit);
    return (longint'(id) << 13) | (longint'(proj) << 12) | longint'(unit);
  endfunction

  // Paced sinks: cell c of a step may be taken from pace_start + pace_period * c on
  int pace_period;
  longint pace_start;
  int pace_step;
  longint pace_lag;
  int pace_cells;

  // Dropped-run case: the request presented while the write port was held, and what
  // went out of the killed step after its kill
  int skip_step;
  bit held_seen;
  longint held_addr;
  int held_beats;
  int skip_late_reqs;
  int skip_records;

  function automatic logic [15:0] cell_value(longint c_addr, int cell_no, int s);
    longint a;
    a = (c_addr >> 7) + longint'(cell_no) * 64'd2654435761 + longint'(s) * 64'd40503;
    return 16'((a >> 7) ^ (a >> 21) ^ longint'(s * 3));
  endfunction

  function automatic int find_step(logic [TENANT_W-1:0] tenant, logic [SLOT_W-1:0] slot);
    for (int i = step_count - 1; i >= 0 && i >= step_count - 8; i--) begin
      if ((TENANT_W'(steps[i].id) == tenant) && (SLOT_W'(steps[i].id >> TENANT_W) == slot)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit step_dead(int id);
    return steps[id].killed >= 0 || steps[id].done >= 0 || steps[id].first_err >= 0;
  endfunction

  function automatic bit dead_tag(logic [TAG_W-1:0] tag);
    for (int i = step_count - 1; i >= 0 && i >= step_count - 8; i--) begin
      if (steps[i].tag == tag && step_dead(i)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Anything written for a step after its report shows up as an unexpected address
  task automatic forget_records(int id);
    longint keys[$];
    foreach (records[a]) begin
      if (records[a].step_id == id) begin
        keys.push_back(a);
      end
    end
    foreach (keys[k]) begin
      records.delete(keys[k]);
    end
  endtask

  task automatic fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic note_error(int id, dma_err_e err);
    if (steps[id].first_err < 0) begin
      steps[id].first_err  = cycle;
      steps[id].err_status = (err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
    end
  endtask

  // Cell-record reads
  int rd_pos;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    st_rd.beat_valid <= 1'b0;
    st_rd.beat_last <= 1'b0;
    st_rd.beat_err <= DE_OK;
    st_rd.req_ready <= ($urandom_range(99) < ready_pct);
    if (!rst_n) begin
      rd_queue.delete();
      rd_pos = 0;
      st_rd.req_ready <= 1'b0;
    end else begin
      if (st_rd.req_valid && st_rd.req_ready) begin
        mem_req_t r;
        int id;
        id = find_step(st_rd.req.tenant, st_rd.req.slot);
        if (id < 0) begin
          fail("cell-record read of no known step");
        end else begin
          r.step_id = id;
          r.addr = longint'(st_rd.req.addr);
          r.beats = int'(st_rd.req.beats_m1) + 1;
          r.due = cycle + longint'($urandom_range(lat_max, lat_min));
          r.err = DE_OK;
          if ($urandom_range(999) < rd_err_pct) begin
            r.err = ($urandom_range(1) == 0) ? DE_WINDOW : DE_BUS;
          end
          if (r.addr[5:0] != 0 || !st_rd.req.slot_valid || steps[id].cells == 0 ||
              r.addr < steps[id].c_addr ||
              r.addr + 64 * r.beats > steps[id].c_addr + 128 * steps[id].cells) begin
            fail($sformatf("bad cell-record read of step %0d at %h", id, r.addr));
          end
          rd_queue.push_back(r);
        end
      end
      if (rd_queue.size() != 0 && rd_queue[0].due <= cycle && $urandom_range(99) < beat_pct) begin
        mem_req_t r;
        longint addr;
        int cell_no;
        int half;
        r = rd_queue[0];
        addr = r.addr + 64 * rd_pos;
        cell_no = int'((addr - steps[r.step_id].c_addr) >> 7);
        half = int'(((addr - steps[r.step_id].c_addr) >> 6) & 1);
        st_rd.beat_valid <= 1'b1;
        st_rd.beat_err   <= r.err;
        for (int i = 0; i < 32; i++) begin
          st_rd.beat_data[i*16+:16] <= cell_value(steps[r.step_id].c_addr, cell_no, 32 * half + i);
        end
        if (r.err != DE_OK) begin
          note_error(r.step_id, r.err);
        end
        if (rd_pos == r.beats - 1) begin
          st_rd.beat_last <= 1'b1;
          rd_pos = 0;
          void'(rd_queue.pop_front());
        end else begin
          rd_pos++;
        end
      end
    end
  end

  // Writes: check every beat and strobe, answer in order
  mem_req_t wr_queue[$];
  mem_req_t resp_queue[$];
  int wr_pos;

  task automatic check_request(int id, longint addr, int beats);
    longint base;
    int unit_bytes;
    int per_run;
    int total;
    int first;
    int want_beats;
    if (addr >= steps[id].h_addr && addr < steps[id].h_addr + 64 * 4096) begin
      base = steps[id].h_addr;
      unit_bytes = 64;
    end else if (addr >= steps[id].out_addr && addr < steps[id].out_addr + 64 * 4096) begin
      base = steps[id].out_addr;
      unit_bytes = 64;
    end else begin
      base = steps[id].c_addr;
      unit_bytes = 128;
    end
    per_run = 16 * 64 / unit_bytes;
    first   = int'((addr - base) / unit_bytes);
    // Runs of each destination go out in column order, each starting where the last ended
    begin
      int dest;
      dest = (base == steps[id].h_addr) ? 0 : ((base == steps[id].out_addr) ? 1 : 2);
      if (first != steps[id].next_record[dest]) begin
        fail($sformatf(
             "step %0d destination %0d: burst at record %0d, expected %0d",
             id,
             dest,
             first,
             steps[id].next_record[dest]
             ));
      end
      steps[id].next_record[dest] = first + beats * 64 / unit_bytes;
    end
    if (base == steps[id].c_addr) begin
      total = steps[id].cells;
    end else if (steps[id].ltype == LT_PLSTM) begin
      total = steps[id].proj;
    end else begin
      total = steps[id].cells;
    end
    // Contiguous columns go out as full 16-beat bursts from aligned runs
    want_beats = ((total - first < per_run) ? total - first : per_run) * unit_bytes / 64;
    if (first % per_run != 0 || beats != want_beats) begin
      fail($sformatf("step %0d burst at record %0d of %0d has %0d beats", id, first, total, beats));
    end
    if (beats == 16) begin
      full_bursts++;
    end
  endtask

  always @(posedge clk) begin
    st_wr.req_ready  <= ($urandom_range(99) < ready_pct) && !wr_hold;
    st_wr.data_ready <= ($urandom_range(99) < ready_pct);
    st_wr.resp_valid <= 1'b0;
    st_wr.resp_err   <= DE_OK;
    if (!rst_n) begin
      wr_queue.delete();
      resp_queue.delete();
      wr_pos = 0;
      st_wr.req_ready  <= 1'b0;
      st_wr.data_ready <= 1'b0;
    end else begin
      if (st_wr.req_valid && st_wr.req_ready) begin
        mem_req_t r;
        int id;
        id = find_step(st_wr.req.tenant, st_wr.req.slot);
        if (id < 0 || !st_wr.req.slot_valid) begin
          fail("write request of no known step");
        end else begin
          r.step_id = id;
          r.addr = longint'(st_wr.req.addr);
          r.beats = int'(st_wr.req.beats_m1) + 1;
          r.err = DE_OK;
          if (r.beats > 16 || r.addr[5:0] != 0) begin
            fail("write request over 16 beats or unaligned");
          end
          check_request(id, r.addr, r.beats);
          if (id == skip_step) begin
            skip_late_reqs++;
            if (steps[id].killed < 0) begin
              fail("test bug: write of the dropped-run step before its kill");
            end else if (!held_seen || r.addr != held_addr || r.beats != held_beats) begin
              fail($sformatf(
                   "step %0d killed behind a held port wrote %0d beats at %h", id, r.beats, r.addr
                   ));
            end
          end
          if (steps[id].killed >= 0 && cycle > steps[id].killed + 1) begin
            steps[id].late_writes++;
          end
          steps[id].writes_open++;
          wr_queue.push_back(r);
        end
      end
      if (wr_hold && st_wr.req_valid && !held_seen) begin
        held_seen  = 1;
        held_addr  = longint'(st_wr.req.addr);
        held_beats = int'(st_wr.req.beats_m1) + 1;
        if (find_step(st_wr.req.tenant, st_wr.req.slot) != skip_step) begin
          fail("request held at the port is not of the dropped-run step");
        end
      end
      if (st_wr.data_valid && st_wr.data_ready) begin
        mem_req_t r;
        longint   addr;
        if (wr_queue.size() == 0) begin
          fail("write data before its request");
        end else begin
          r = wr_queue[0];
          addr = r.addr + 64 * wr_pos;
          if (st_wr.data_last != (wr_pos == r.beats - 1)) begin
            fail("data_last out of place");
          end
          if (!records.exists(addr) || records[addr].step_id != r.step_id) begin
            fail($sformatf("write of step %0d to unexpected address %h", r.step_id, addr));
          end else begin
            if (records[addr].written) begin
              fail($sformatf("record %h written twice", addr));
            end
            records[addr].written = 1;
            if (st_wr.strb != records[addr].strb) begin
              fail($sformatf("strobes at %h: %h, want %h", addr, st_wr.strb, records[addr].strb));
            end
            for (int b = 0; b < 64; b++) begin
              if (records[addr].strb[b] && st_wr.data[b*8+:8] != records[addr].data[b*8+:8]) begin
                fail($sformatf(
                     "byte %0d at %h: %h, want %h",
                     b,
                     addr,
                     st_wr.data[b*8+:8],
                     records[addr].data[b*8+:8]
                     ));
              end
            end
            beats_checked++;
          end
          if (wr_pos == r.beats - 1) begin
            wr_pos = 0;
            r.due  = cycle + longint'($urandom_range(lat_max, lat_min));
            if ($urandom_range(999) < wr_err_pct) begin
              r.err = ($urandom_range(1) == 0) ? DE_WINDOW : DE_BUS;
            end
            resp_queue.push_back(r);
            void'(wr_queue.pop_front());
          end else begin
            wr_pos++;
          end
        end
      end
      if (resp_queue.size() != 0 && resp_queue[0].due <= cycle && $urandom_range(1) == 0) begin
        mem_req_t r;
        r = resp_queue.pop_front();
        st_wr.resp_valid <= 1'b1;
        st_wr.resp_err   <= r.err;
        steps[r.step_id].writes_open--;
        if (r.err != DE_OK) begin
          note_error(r.step_id, r.err);
        end
      end
    end
  end

  // Scheduler model
  int sched_left;

  // Unit counts that are no multiple of LANES, single units and one unit per engine
  function automatic int odd_count();
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0, 1: return 1;
      2: return 2;
      3: return 3;
      4: return LANES + 1;
      5: return 2 * LANES - 1;
      6: return 4 * LANES + 3;
      7: return 33;
      default: return $urandom_range(1, 40);
    endcase
  endfunction

  function automatic int engine_units(int count, int engine);
    return (count > engine) ? (count - engine + ENGINES - 1) / ENGINES : 0;
  endfunction

  task automatic make_step(output step_t st, input int id);
    int limit;
    st.id = id;
    st.ltype = big_steps ? big_type : layer_type_e'($urandom_range(3));
    limit = MAX_COLS / LANES;
    if (big_steps) begin
      st.cells = MAX_COLS;
    end else if (odd_steps) begin
      st.cells = odd_count();
    end else begin
      st.cells = LANES * $urandom_range(1, (limit > 8) ? 8 : limit);
    end
    if (st.ltype != LT_PLSTM) begin
      st.proj = 0;
    end else if (odd_steps) begin
      st.proj = odd_count();
    end else begin
      st.proj = LANES * $urandom_range(1, (limit > 8) ? 8 : limit);
    end
    st.h_addr   = 64'h10_0000_0000 + (longint'(id) << 20) + (longint'($urandom_range(255)) << 6);
    st.out_addr = 64'h20_0000_0000 + (longint'(id) << 20) + (longint'($urandom_range(255)) << 6);
    st.c_addr   = 64'h30_0000_0000 + (longint'(id) << 20) + (longint'($urandom_range(255)) << 6);
    for (int s = 0; s < STREAMS; s++) begin
      st.active_mask[s] = ($urandom_range(3) != 0);
      st.zero_mask[s]   = ($urandom_range(2) == 0);
    end
    if ($urandom_range(3) == 0) begin
      st.zero_mask = '0;
    end
    if ($urandom_range(3) == 0) begin
      st.active_mask = '1;
    end
    st.kill_at = ($urandom_range(99) < kill_pct) ? $urandom_range(800) : -1;
    st.killed = -1;
    st.first_err = -1;
    st.err_status = ST_OK;
    st.done = -1;
    st.cells_seen = 0;
    for (int e = 0; e < ENGINES; e++) begin
      st.rec_seen[e] = 0;
    end
    st.cols_sent = 0;
    st.writes_open = 0;
    st.records = 0;
    st.served = -1;
    st.late_writes = 0;
    st.take_kill = take_kills;
    st.kill_due = -1;
    st.merged = 0;
    st.merge_unit = 0;
    st.merge_proj = 0;
    st.next_record = '{0, 0, 0};
    if (take_kills) begin
      st.ltype = LT_FC;
      st.proj = 0;
      st.kill_at = -1;
    end
    if (skip_steps) begin
      st.ltype = LT_LSTM;
      st.cells = SKIP_CELLS;
      st.proj = 0;
      st.kill_at = -1;
    end
  endtask

  always @(posedge clk) begin
    step.cmd_valid  <= 1'b0;
    step.kill_valid <= 1'b0;
    posted_valid    <= 1'b0;
    if (!rst_n) begin
      sched_queue.delete();
      tag_busy = '0;
    end else begin
      if (step.done_valid) begin
        int id;
        status_e want;
        if (sched_queue.size() == 0) begin
          fail("done with no step in flight");
        end else begin
          id = sched_queue.pop_front();
          steps[id].done = cycle;
          if (step.done_tag != steps[id].tag) begin
            fail($sformatf("done tag %0d, expected %0d", step.done_tag, steps[id].tag));
          end
          // A kill in the cycle the report is decided, or later, is ignored
          if (steps[id].killed > cycle - 3) begin
            steps[id].killed = -1;
          end
          if (steps[id].first_err >= 0 &&
              (steps[id].killed < 0 || steps[id].first_err <= steps[id].killed)) begin
            want = steps[id].err_status;
          end else if (steps[id].killed >= 0) begin
            want = ST_ABORTED;
          end else begin
            want = ST_OK;
          end
          if (step.done_status != want) begin
            fail($sformatf("step %0d done status %0d, expected %0d", id, step.done_status, want));
          end
          if (steps[id].writes_open != 0) begin
            fail($sformatf("step %0d done with %0d writes unanswered", id, steps[id].writes_open));
          end
          // A column taken at edge X is held inside through the next cycle, and the report
          // at edge D was decided in the cycle before edge D - 1.
          for (int e = 0; e < ENGINES; e++) begin
            if (taken_step.exists(
                    (cycle - 2) * ENGINES + e
                ) && taken_step[(cycle-2)*ENGINES+e] == id) begin
              fail($sformatf(
                   "step %0d reported while its column taken at %0d was still inside (killed %0d, error %0d)",
                   id,
                   cycle - 2,
                   steps[id].killed,
                   steps[id].first_err
                   ));
            end
          end
          if (steps[id].take_kill && want == ST_ABORTED) begin
            take_kills_seen++;
          end
          if (want == ST_OK) begin
            ok_steps++;
            if (odd_steps) begin
              if (steps[id].cells % LANES != 0 || steps[id].proj % LANES != 0) begin
                odd_ok_steps++;
              end
              if (steps[id].cells == 1 || steps[id].proj == 1) begin
                single_steps++;
              end
              if (steps[id].cells == 1 && steps[id].proj <= 1) begin
                lone_steps++;
              end
            end
            if (steps[id].merged != steps[id].cells + steps[id].proj) begin
              fail($sformatf(
                   "step %0d done after %0d of %0d merged columns",
                   id,
                   steps[id].merged,
                   steps[id].cells + steps[id].proj
                   ));
            end
            if (steps[id].ltype != LT_FC && steps[id].cells_seen != steps[id].cells) begin
              fail($sformatf(
                   "step %0d done after %0d of %0d cell records",
                   id,
                   steps[id].cells_seen,
                   steps[id].cells
                   ));
            end
            foreach (records[a]) begin
              if (records[a].step_id == id && !records[a].written) begin
                fail($sformatf("step %0d done without writing %h", id, a));
                break;
              end
            end
          end else if (want == ST_ABORTED) begin
            aborted_steps++;
            // Only a request already chosen before the kill may still go out
            if (steps[id].late_writes > 1) begin
              fail($sformatf("step %0d wrote %0d requests after its kill", id, steps[id].late_writes
                   ));
            end
          end else begin
            failed_steps++;
          end
          if (id == skip_step) begin
            foreach (records[a]) begin
              if (records[a].step_id == id && records[a].written) begin
                skip_records++;
                if (a < held_addr || a >= held_addr + 64 * held_beats) begin
                  fail($sformatf("record %h of step %0d written after its kill", a, id));
                end
              end
            end
          end
          forget_records(id);
          tag_busy[steps[id].tag] = 1'b0;
          done_count++;
        end
      end

      for (int i = 0; i < sched_queue.size(); i++) begin
        int id;
        id = sched_queue[i];
        if ((steps[id].kill_at >= 0 && steps[id].killed < 0 &&
             cycle >= steps[id].sent + steps[id].kill_at) ||
            (steps[id].take_kill && cycle == steps[id].kill_due)) begin
          step.kill_valid <= 1'b1;
          step.kill_tag   <= steps[id].tag;
          steps[id].killed = cycle;
          // Engines apart: one is held at the merge with a column of the step, or one
          // is two units or more ahead of the other
          if (col_queue[0].size() != 0 && col_queue[1].size() != 0 && col_queue[0][0] == id &&
              col_queue[1][0] == id && col_proj[0] == col_proj[1] &&
              ((col[0].valid && !col[0].ready) || (col[1].valid && !col[1].ready) ||
               col_unit[0] > col_unit[1] + 2 || col_unit[1] > col_unit[0] + 2)) begin
            kills_apart++;
          end
          break;
        end
      end

      if (sched_left > 0 && step.cmd_ready && !step.cmd_valid && $urandom_range(3) != 0) begin
        int tag;
        tag = -1;
        for (int t = 0; t < 4; t++) begin
          if (!tag_busy[t] && tag < 0) begin
            tag = t;
          end
        end
        if (tag >= 0) begin
          step_t st;
          make_step(st, step_count);
          st.tag  = TAG_W'(tag);
          st.sent = cycle + 1;
          if (st.take_kill) begin
            st.kill_due = st.sent + 4;
          end
          steps[step_count] = st;
          tag_busy[tag] = 1'b1;
          step.cmd_valid <= 1'b1;
          step.cmd <= '0;
          step.cmd.tag <= st.tag;
          step.cmd.tenant <= TENANT_W'(st.id);
          step.cmd.slot <= SLOT_W'(st.id >> TENANT_W);
          step.cmd.ltype <= st.ltype;
          step.cmd.cells <= DIM_W'(st.cells);
          step.cmd.proj <= DIM_W'(st.proj);
          step.cmd.rec_width <= DIM_W'((st.ltype == LT_PLSTM) ? st.proj :
                                       (st.ltype == LT_FC) ? 0 : st.cells);
          step.cmd.h_addr <= AXI_ADDR_W'(st.h_addr);
          step.cmd.out_addr <= AXI_ADDR_W'(st.out_addr);
          step.cmd.c_addr <= AXI_ADDR_W'(st.c_addr);
          step.cmd.active_mask <= st.active_mask;
          step.cmd.zero_mask <= st.zero_mask;
          sched_queue.push_back(step_count);
          posted_valid <= 1'b1;
          posted_step  <= step_count;
          step_count++;
          sched_left--;
        end
      end
    end
  end

  // Cell-record sinks: engine e takes cells e, e + ENGINES and so on, in chunk order,
  // with the zero mask applied

  for (genvar e = 0; e < ENGINES; e++) begin : g_sink
    function automatic bit paced_off(int id);
      if (pace_period == 0 || id != pace_step || pace_start < 0) begin
        return 0;
      end
      return cycle < pace_start + longint'(pace_period) *
          longint'(e + ENGINES * steps[id].rec_seen[e]);
    endfunction

    always @(posedge clk) begin
      bit paced;
      paced = 0;
      if (cs_queue[e].size() != 0) begin
        paced = paced_off(cs_queue[e][0]);
      end
      cstate[e].ready <= ($urandom_range(99) < sink_pct[e]) && !paced;
      if (!rst_n) begin
        cs_queue[e].delete();
        cs_chunk[e] = 0;
      end else begin
        if (posted_valid) begin
          cs_queue[e].push_back(posted_step);
        end
        // Steps without records of this engine, and dead steps, drop out of the order
        while (cs_queue[e].size() != 0 && (steps[cs_queue[e][0]].ltype == LT_FC || engine_units(
            steps[cs_queue[e][0]].cells, e
        ) == 0 || (step_dead(
            cs_queue[e][0]
        ) && !(cstate[e].valid && cstate[e].tag == steps[cs_queue[e][0]].tag)))) begin
          void'(cs_queue[e].pop_front());
          cs_chunk[e] = 0;
        end
        if (cstate[e].valid && cstate[e].ready) begin
          int id;
          int cell_no;
          if (cs_queue[e].size() == 0 || cstate[e].tag != steps[cs_queue[e][0]].tag) begin
            // The last records of a step that was just killed or failed may still pass
            if (!dead_tag(cstate[e].tag)) begin
              fail($sformatf(
                   "engine %0d: cell record of an unexpected step: tag %0d cell %0d, expected step %0d",
                   e,
                   cstate[e].tag,
                   cstate[e].cell_index,
                   (cs_queue[e].size() != 0) ? cs_queue[e][0] : -1
                   ));
            end
          end else begin
            id = cs_queue[e][0];
            cell_no = e + ENGINES * steps[id].rec_seen[e];
            if (pace_period != 0 && id == pace_step && cs_chunk[e] == 0) begin
              if (pace_start < 0) begin
                pace_start = cycle;
              end else if (cycle - (pace_start + longint'(pace_period) * longint'(cell_no)) >
                           pace_lag) begin
                pace_lag = cycle - (pace_start + longint'(pace_period) * longint'(cell_no));
              end
              pace_cells++;
            end
            if (int'(cstate[e].cell_index) != (cell_no % MAX_COLS) ||
                int'(cstate[e].chunk) != cs_chunk[e]) begin
              fail($sformatf(
                   "engine %0d: step %0d record %0d chunk %0d, expected %0d chunk %0d",
                   e,
                   id,
                   cstate[e].cell_index,
                   cstate[e].chunk,
                   cell_no,
                   cs_chunk[e]
                   ));
            end
            for (int lane = 0; lane < ACT_LANES; lane++) begin
              int s;
              logic [15:0] want;
              s = cs_chunk[e] * ACT_LANES + lane;
              want = steps[id].zero_mask[s] ? 16'h0 : cell_value(steps[id].c_addr, cell_no, s);
              if (cstate[e].value[lane] != want) begin
                fail($sformatf(
                     "step %0d cell %0d stream %0d: %h, want %h",
                     id,
                     cell_no,
                     s,
                     cstate[e].value[lane],
                     want
                     ));
              end
            end
            chunks_checked++;
            if (cs_chunk[e] == ACT_CHUNKS - 1) begin
              records_dealt[e]++;
              cs_chunk[e] = 0;
              steps[id].rec_seen[e]++;
              steps[id].cells_seen++;
              if (steps[id].cells_seen == steps[id].cells) begin
                steps[id].served = cycle;
              end
              if (steps[id].rec_seen[e] == engine_units(steps[id].cells, e)) begin
                void'(cs_queue[e].pop_front());
              end
            end else begin
              cs_chunk[e]++;
            end
          end
        end
      end
    end
  end

  // Column source: a gate cell waits for its cell record

  task automatic expect_record(int id, longint addr, logic [AXI_DATA_W-1:0] data,
                               logic [AXI_STRB_W-1:0] strb);
    if (records.exists(addr)) begin
      fail($sformatf("test bug: record %h generated twice", addr));
    end
    records[addr] = '{step_id: id, data: data, strb: strb, written: 0};
    steps[id].records++;
  endtask

  // Record images an accepted column should produce
  task automatic expect_column(int e);
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    int id;
    id   = pending_col[e].id;
    data = '0;
    strb = '0;
    for (int s = 0; s < STREAMS; s++) begin
      data[s*8+:8] = pending_h[e][s];
      strb[s] = steps[id].active_mask[s];
    end
    if (pending_col[e].wr_h) begin
      expect_record(id, steps[id].h_addr + 64 * pending_col[e].number, data, strb);
    end
    if (pending_col[e].wr_out) begin
      expect_record(id, steps[id].out_addr + 64 * pending_col[e].number, data, strb);
    end
    if (pending_col[e].wr_c) begin
      for (int half = 0; half < 2; half++) begin
        data = '0;
        strb = '0;
        for (int i = 0; i < 32; i++) begin
          if (32 * half + i < STREAMS) begin
            data[i*16+:16] = pending_c[e][32*half+i];
            strb[2*i] = steps[id].active_mask[32*half+i];
            strb[2*i+1] = steps[id].active_mask[32*half+i];
          end
        end
        expect_record(id, steps[id].c_addr + 128 * pending_col[e].number + 64 * half, data, strb);
      end
    end
  endtask

  function automatic bit has_unit(int id, bit proj, int unit);
    return unit < (proj ? steps[id].proj : steps[id].cells);
  endfunction

  // Column sources: engine e sends units e, e + ENGINES and so on of each phase, a gate
  // cell only after its cell record, and marks its own last column of the step
  for (genvar e = 0; e < ENGINES; e++) begin : g_source
    task automatic send_column(int id, int number, bit wr_h, bit wr_out, bit wr_c, bit last);
      logic [STREAMS-1:0][  W8_W-1:0] h;
      logic [STREAMS-1:0][CELL_W-1:0] c;
      if (cycle < steps[id].sent) begin
        fail($sformatf("test bug: column of step %0d ahead of its step command", id));
      end
      for (int s = 0; s < STREAMS; s++) begin
        h[s] = W8_W'($urandom());
        c[s] = CELL_W'($urandom());
      end
      col[e].valid <= 1'b1;
      col[e].tag <= steps[id].tag;
      col[e].col <= ROW_W'(number);
      col[e].wr_h <= wr_h;
      col[e].wr_out <= wr_out;
      col[e].wr_c <= wr_c;
      col[e].last <= last;
      col[e].h <= h;
      col[e].c <= c;
      pending_col[e] = '{id, number, wr_h, wr_out, wr_c};
      sent_h[column_key(id, col_proj[e], number)] = h;
      pending_h[e] = h;
      pending_c[e] = c;
    endtask

    always @(posedge clk) begin
      if (!rst_n) begin
        col[e].valid <= 1'b0;
        col_queue[e].delete();
        col_unit[e] = e;
        col_proj[e] = 0;
      end else begin
        if (posted_valid) begin
          col_queue[e].push_back(posted_step);
        end
        if (col[e].valid && !col[e].ready) begin
          held_cycles[e]++;
        end
        if (col[e].valid && col[e].ready) begin
          taken_step[cycle*ENGINES+e] = pending_col[e].id;
          if (steps[pending_col[e].id].done < 0) begin
            expect_column(e);
          end
          col[e].valid <= 1'b0;
        end
        if (!col[e].valid || col[e].ready) begin
          // Dead steps and steps without a further unit of this engine drop out
          while (col_queue[e].size() != 0 && ((step_dead(
              col_queue[e][0]
          ) && cycle != steps[col_queue[e][0]].kill_due) || !has_unit(
              col_queue[e][0], col_proj[e], col_unit[e]
          ))) begin
            if (!step_dead(
                    col_queue[e][0]
                ) && !col_proj[e] && steps[col_queue[e][0]].ltype == LT_PLSTM && has_unit(
                    col_queue[e][0], 1, e
                )) begin
              col_proj[e] = 1;
              col_unit[e] = e;
            end else begin
              void'(col_queue[e].pop_front());
              col_unit[e] = e;
              col_proj[e] = 0;
            end
          end
          // A step killed on intake offers its first column in its kill cycle
          if (col_queue[e].size() != 0 && ($urandom_range(
                  99
              ) < col_pct[e] || cycle == steps[col_queue[e][0]].kill_due) &&
                  (!steps[col_queue[e][0]].take_kill ||
                   cycle == steps[col_queue[e][0]].kill_due)) begin
            int id;
            int unit;
            bit proj;
            bit gate_cell;
            id = col_queue[e][0];
            unit = col_unit[e];
            proj = col_proj[e];
            gate_cell = (steps[id].ltype != LT_FC) && !proj;
            if (!gate_cell || steps[id].rec_seen[e] > unit / ENGINES) begin
              bit last;
              // Own last column: no later unit in this phase, and none in a later one
              last = !has_unit(id, proj, unit + ENGINES) &&
                  (proj || steps[id].ltype != LT_PLSTM || !has_unit(id, 1, e));
              case (steps[id].ltype)
                LT_FC:   send_column(id, unit, 0, 1, 0, last);
                LT_PLSTM: begin
                  if (!proj) begin
                    send_column(id, unit, 0, 0, 1, last);
                  end else begin
                    send_column(id, unit, 1, 1, 0, last);
                  end
                end
                default: send_column(id, unit, 1, 1, 1, last);
              endcase
              col_unit[e] = unit + ENGINES;
            end
          end
        end
      end
    end
  end

  // Merge check: every column the column stage takes is the next unit of the oldest step
  // in dealt order, and is the column that unit's engine sent
  always @(posedge clk) begin
    if (rst_n && u_dut.u_writer.u_merge.merge_valid && u_dut.u_writer.u_merge.stage_free) begin
      int id;
      int unit;
      int engine;
      logic [TAG_W-1:0] tag;
      longint key;
      id  = -1;
      tag = u_dut.slot_tag[u_dut.u_writer.u_merge.merge_owner];
      foreach (sched_queue[i]) begin
        if (steps[sched_queue[i]].tag == tag) id = sched_queue[i];
      end
      engine = int'(u_dut.u_writer.u_merge.merge_engine);
      if (id < 0) begin
        fail($sformatf("merged column of tag %0d, no step in flight", tag));
      end else begin
        unit = steps[id].merge_unit;
        key  = column_key(id, steps[id].merge_proj, unit);
        if (unit >= (steps[id].merge_proj ? steps[id].proj : steps[id].cells)) begin
          fail($sformatf("step %0d: merged column past its units", id));
        end else if (int'(u_dut.u_writer.u_merge.merge_col) != unit || engine != unit % ENGINES) begin
          fail($sformatf(
               "step %0d: merged column %0d from engine %0d, expected unit %0d",
               id,
               u_dut.u_writer.u_merge.merge_col,
               engine,
               unit
               ));
        end else if (!sent_h.exists(key) || sent_h[key] != u_dut.u_writer.u_merge.merge_h) begin
          fail($sformatf(
               "step %0d: merged unit %0d is not the column engine %0d sent", id, unit, engine));
        end
        merges_checked++;
        if (u_dut.u_writer.u_merge.hold_valid[engine]) merges_held[engine]++;
        if (engine == 0 ? (col[1].valid && !col[1].ready) : (col[0].valid && !col[0].ready)) begin
          merges_ahead++;
        end
        steps[id].merged++;
        if (!steps[id].merge_proj && steps[id].ltype == LT_PLSTM && unit + 1 == steps[id].cells) begin
          steps[id].merge_proj = 1;
          steps[id].merge_unit = 0;
        end else begin
          steps[id].merge_unit = unit + 1;
        end
      end
    end
  end

  task automatic run_steps(int count);
    sched_left = count;
    while (sched_left > 0 || done_count < step_count) begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $fatal(1, "watchdog: %0d of %0d steps done", done_count, step_count);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic set_engines(int col0, int col1, int sink0, int sink1);
    col_pct[0]  = col0;
    col_pct[1]  = col1;
    sink_pct[0] = sink0;
    sink_pct[1] = sink1;
  endtask

  task automatic set_knobs(int ready, int beat, int lmin, int lmax, int rd_err, int wr_err,
                           int kill);
    ready_pct = ready;
    beat_pct = beat;
    lat_min = lmin;
    lat_max = lmax;
    rd_err_pct = rd_err;
    wr_err_pct = wr_err;
    kill_pct = kill;
  endtask

  // A recurrent step whose columns all enter while the write port is held is killed, so
  // only the request already on the port may go out and its other runs must be skipped.
  // A second step is posted behind it before the port opens. If the rings were not read
  // past the skipped runs, its beats would carry the killed step's data.
  task automatic dropped_runs();
    longint limit;
    int id;
    set_knobs(70, 70, 4, 80, 0, 0, 0);
    set_engines(100, 100, 70, 70);
    skip_steps = 1;
    wr_hold = 1;
    held_seen = 0;
    skip_late_reqs = 0;
    skip_records = 0;
    id = step_count;
    skip_step = id;
    sched_left = 1;
    while (step_count == id) begin
      @(posedge clk);
    end

    // Every column of the step taken, and its runs sealed behind the held port
    limit = cycle + 20_000;
    while (steps[id].records != 4 * SKIP_CELLS && cycle < limit) begin
      @(posedge clk);
    end
    if (steps[id].records != 4 * SKIP_CELLS) begin
      fail($sformatf(
           "test bug: %0d of %0d records of step %0d taken behind the held port",
           steps[id].records,
           4 * SKIP_CELLS,
           id
           ));
    end
    repeat (40) @(posedge clk);
    if (!held_seen) begin
      fail("no state write presented while the port was held");
    end

    // Kill, then the next step, then open the port
    steps[id].kill_at = int'(cycle - steps[id].sent);
    while (steps[id].killed < 0) begin
      @(posedge clk);
    end
    sched_left = 1;
    while (step_count == id + 1) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    wr_hold = 0;
    run_steps(0);
    skip_steps = 0;
    set_engines(60, 60, 70, 70);

    if (steps[id].done < 0 || steps[id+1].done < 0) begin
      fail("dropped-run steps not reported");
    end
    if (skip_late_reqs > 1) begin
      fail($sformatf("step %0d killed behind a held port sent %0d requests", id, skip_late_reqs));
    end
    if (skip_records != skip_late_reqs * held_beats) begin
      fail($sformatf(
           "step %0d killed behind a held port wrote %0d records, want %0d",
           id,
           skip_records,
           skip_late_reqs * held_beats
           ));
    end
    $display("step killed behind a held port: %0d request after the kill, %0d of %0d records out",
             skip_late_reqs, skip_records, 4 * SKIP_CELLS);
    skip_step = -1;
  endtask

  longint big_start;

  // Full-size recurrent step at a latency of 256 cycles with both sinks paced to one cell
  // every period cycles between them. Each record must be ready when it is due, so it is
  // taken no later than the cycle after, the sink's ready being a register.
  task automatic paced_step(layer_type_e ltype, int period);
    set_knobs(100, 100, 256, 256, 0, 0, 0);
    set_engines(100, 100, 100, 100);
    big_steps = 1;
    big_type = ltype;
    pace_period = period;
    pace_step = step_count;
    pace_start = -1;
    pace_lag = 0;
    pace_cells = 0;
    big_start = cycle;
    run_steps(1);
    big_steps = 0;
    big_type = LT_LSTM;
    pace_period = 0;
    $display(
        "%s step of %0d cells at latency 256, one cell per %0d cycles: first record after %0d cycles, latest record %0d cycles behind, done in %0d",
        (ltype == LT_GRU) ? "GRU" : "LSTM", MAX_COLS, period, pace_start - big_start, pace_lag,
        steps[step_count-1].done - big_start);
    if (pace_cells != MAX_COLS || pace_lag > 1) begin
      fail($sformatf(
           "cell records fell %0d cycles behind one cell per %0d cycles (%0d records)",
           pace_lag,
           period,
           pace_cells
           ));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    step.cmd_valid = 1'b0;
    step.kill_valid = 1'b0;
    col[0].valid = 1'b0;
    col[1].valid = 1'b0;
    st_rd.beat_valid = 1'b0;
    st_wr.resp_valid = 1'b0;
    set_engines(60, 60, 70, 70);
    big_steps = 0;
    big_type = LT_LSTM;
    odd_steps = 0;
    skip_steps = 0;
    wr_hold = 0;
    skip_step = -1;
    pace_period = 0;
    set_knobs(70, 70, 4, 80, 0, 0, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed steps, random latency and back-pressure
    run_steps(60);

    // Read errors, then write errors, with kills
    set_knobs(70, 70, 4, 150, 40, 0, 25);
    run_steps(50);
    set_knobs(70, 70, 4, 150, 0, 30, 25);
    run_steps(50);

    // Full-size recurrent step at a latency of 256 cycles, fast consumers
    set_knobs(100, 100, 256, 256, 0, 0, 0);
    set_engines(100, 100, 100, 100);
    big_steps = 1;
    big_start = cycle;
    run_steps(1);
    big_steps = 0;
    $display("recurrent step of %0d cells at latency 256: records in %0d cycles, done in %0d",
             MAX_COLS, steps[step_count-1].served - big_start,
             steps[step_count-1].done - big_start);
    if (steps[step_count-1].served - big_start > MAX_COLS * ACT_CHUNKS * 4 + 600) begin
      fail("cell records not kept up with one cell per ACT_CHUNKS * 4 cycles");
    end

    // Both engines on four-group rows: LSTM one cell per 8 cycles, GRU one per 6
    paced_step(LT_LSTM, 8);
    paced_step(LT_GRU, 6);
    set_engines(60, 60, 70, 70);

    // Reset in mid-traffic, then carry on
    set_knobs(70, 70, 4, 80, 0, 0, 0);
    sched_left = 6;
    repeat (800) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    sched_left = 0;
    done_count = step_count;
    records.delete();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    run_steps(30);

    // Kills in the cycle a step's first column is taken, one step at a time, so the
    // column in the merge stage is all that is left of the step
    set_knobs(70, 70, 4, 80, 0, 0, 0);
    take_kills = 1;
    repeat (12) begin
      run_steps(1);
    end
    take_kills = 0;
    if (take_kills_seen != 12) begin
      fail($sformatf("%0d of 12 steps killed on intake reported aborted", take_kills_seen));
    end

    // Runs of a killed step skipped behind a held write port
    dropped_runs();

    // Odd unit counts and single units
    odd_steps = 1;
    run_steps(80);

    // One engine much slower than the other, each way round, so the merge holds the
    // fast one
    set_engines(100, 4, 100, 10);
    run_steps(25);
    set_engines(4, 100, 10, 100);
    run_steps(25);

    // Kills while the engines are at different units
    odd_steps = 0;
    set_knobs(70, 70, 4, 80, 0, 0, 60);
    set_engines(100, 8, 100, 20);
    run_steps(60);
    set_engines(8, 100, 20, 100);
    run_steps(60);
    set_engines(60, 60, 70, 70);

    // Cell records held back by a long latency
    odd_steps = 1;
    set_knobs(70, 70, 900, 1200, 0, 0, 0);
    set_engines(100, 100, 100, 100);
    run_steps(20);
    set_engines(60, 60, 70, 70);
    set_knobs(70, 70, 4, 80, 0, 0, 0);
    odd_steps = 0;

    if (ok_steps < 100 || aborted_steps == 0 || failed_steps < 4 || full_bursts < 50 ||
        chunks_checked < 1000) begin
      fail($sformatf(
           "too little coverage: ok %0d aborted %0d failed %0d bursts %0d chunks %0d",
           ok_steps,
           aborted_steps,
           failed_steps,
           full_bursts,
           chunks_checked
           ));
    end
    if (single_steps < 10 || lone_steps < 5 || odd_ok_steps < 40 || held_cycles[0] < 100 ||
        held_cycles[1] < 100 || kills_apart < 5) begin
      fail($sformatf(
           "too little coverage: single-unit %0d, engine 1 idle %0d, odd counts %0d, held %0d and %0d cycles, kills apart %0d",
           single_steps,
           lone_steps,
           odd_ok_steps,
           held_cycles[0],
           held_cycles[1],
           kills_apart
           ));
    end
    if (records_dealt[0] == 0 || records_dealt[1] == 0 || merges_checked < 1000 ||
        merges_held[0] < 100 || merges_held[1] < 100 || merges_ahead < 100) begin
      fail($sformatf(
           "too little deal and merge coverage: records %0d and %0d, merges %0d, from the hold %0d and %0d, with the other engine held %0d",
           records_dealt[0],
           records_dealt[1],
           merges_checked,
           merges_held[0],
           merges_held[1],
           merges_ahead
           ));
    end
    $display(
        "records dealt to engine 0 %0d, engine 1 %0d; columns merged in dealt order %0d, from engine 0's hold %0d, from engine 1's hold %0d, with the other engine held %0d",
        records_dealt[0], records_dealt[1], merges_checked, merges_held[0], merges_held[1],
        merges_ahead);
    $display("steps ok %0d, aborted %0d, failed %0d; beats %0d, 16-beat bursts %0d, chunks %0d",
             ok_steps, aborted_steps, failed_steps, beats_checked, full_bursts, chunks_checked);
    $display(
        "odd counts ok %0d, single-unit phases %0d, engine 1 without units %0d; engines held at the merge %0d and %0d cycles; kills with the engines apart %0d",
        odd_ok_steps, single_steps, lone_steps, held_cycles[0], held_cycles[1], kills_apart);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS state");
    $finish;
  end

endmodule
