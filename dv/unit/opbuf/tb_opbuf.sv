// Operand buffer unit test with memory, two array models, two m_t writers and a scheduler model
module tb_opbuf;
  import bnp_pkg::*;

  localparam int LATENCY = 2;
  localparam int WATCHDOG = 6_000_000;
  localparam int MAX_STEPS = 1024;

  // Kill points, each reached only by the step that is given it
  typedef enum int {
    KS_NONE,
    KS_GATE_ONE_ENDED,
    KS_MT_ONE_LAST,
    KS_PROJ_READING,
    KS_PROJ_ONE_ENDED,
    KS_GATE_SINGLE,
    KS_PROJ_SINGLE
  } kill_state_e;
  localparam int KILL_STATES = 7;

  typedef struct {
    int id;
    logic [TAG_W-1:0] tag;
    layer_type_e ltype;
    int in_width;
    int rec_width;
    int cells;
    int proj;
    int k_gate;
    int k_proj;
    longint x_addr;
    longint h_addr;
    logic [STREAMS-1:0] zero_mask;
    int kill_at;
    kill_state_e kill_state;
    longint sent;
    longint killed;
    longint first_err;
    status_e err_status;
    longint done;
    int gate_half;
    int proj_half;
    int beats_requested;
    longint first_req;
    longint ready_at;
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
    int age;
    logic half;
    logic proj;
    logic [LANES-1:0][OFFSET_W-1:0] offset;
  } read_check_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  bnp_step_if step ();
  bnp_dma_rd_if op_rd ();
  bnp_opread_if rd[ENGINES] ();
  bnp_mwr_if mwr[ENGINES] ();

  bnp_opbuf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .op_rd(op_rd),
      .rd(rd),
      .mwr(mwr)
  );

  always #5 clk = ~clk;

  // Run knobs
  int seed;
  int ready_pct;
  int beat_pct;
  int lat_min;
  int lat_max;
  int err_pct;
  int kill_pct;
  bit plstm_only;
  bit big_steps;
  int odd_pct;
  int single_pct;
  int skew_pct;
  int state_kill_pct;

  // Scoreboard
  step_t steps[MAX_STEPS];
  int step_count;
  int done_count;
  int sched_queue[$];
  int engine_queue[ENGINES][$];
  logic [3:0] tag_busy;
  int tag_step[STEP_TAGS];
  mem_req_t mem_queue[$];
  read_check_t read_checks[ENGINES][$];
  logic [STREAMS-1:0][W8_W-1:0] mt_image[longint];
  int errors;
  int reads_checked;
  int bytes_checked;
  int ok_steps;
  int aborted_steps;
  int failed_steps;
  int plstm_ok;
  longint last_sched_event;
  int prefetch_checked;
  int prefetch_wide;
  int prefetch_narrow;
  int prefetch_at_limit;

  // Per step and engine: delays and the cycles of its ends
  int read_delay[MAX_STEPS][ENGINES];
  int proj_delay[MAX_STEPS][ENGINES];
  int mt_delay[MAX_STEPS][ENGINES];
  longint gate_seen_at[MAX_STEPS][ENGINES];
  longint gate_end_at[MAX_STEPS][ENGINES];
  longint proj_seen_at[MAX_STEPS][ENGINES];
  longint proj_end_at[MAX_STEPS][ENGINES];
  longint mt_last_at[MAX_STEPS][ENGINES];

  // Coverage counts
  int dual_reads;
  int dual_mt_writes;
  int late_gate_ends;
  int late_mt_lasts;
  int late_proj_ends;
  int single_gate_ok;
  int single_mt_ok;
  int single_proj_ok;
  int odd_ok;
  int kill_hits[KILL_STATES];

  function automatic logic [W8_W-1:0] mem_byte(longint addr, int s);
    longint a;
    a = (addr >> 6) * 64'd2654435761 + longint'(s) * 64'd40503;
    return W8_W'((a >> 11) ^ (a >> 3) ^ longint'(s));
  endfunction

  function automatic logic [W8_W-1:0] operand_byte(int id, int col, int s);
    if (col < steps[id].in_width) begin
      return mem_byte(steps[id].x_addr + 64 * col, s);
    end
    if (steps[id].zero_mask[s]) begin
      return '0;
    end
    return mem_byte(steps[id].h_addr + 64 * (col - steps[id].in_width), s);
  endfunction

  function automatic int find_step(logic [TENANT_W-1:0] tenant, logic [SLOT_W-1:0] slot);
    for (int i = step_count - 1; i >= 0 && i >= step_count - 8; i--) begin
      if ((TENANT_W'(steps[i].id) == tenant) && (SLOT_W'(steps[i].id >> TENANT_W) == slot)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Units of engine e, dealt as unit u to engine u mod ENGINES
  function automatic int units_of(int count, int e);
    return (count > e) ? (count - e + ENGINES - 1) / ENGINES : 0;
  endfunction

  function automatic int gate_units(int id);
    return steps[id].cells;
  endfunction

  function automatic int proj_units(int id);
    return (steps[id].ltype == LT_PLSTM) ? steps[id].proj : 0;
  endfunction

  function automatic bit is_plstm(int id);
    return steps[id].ltype == LT_PLSTM;
  endfunction

  function automatic int ceil_entries(int cols);
    return (cols + LANES - 1) / LANES;
  endfunction

  function automatic bit step_dead(int id);
    return steps[id].killed >= 0 || steps[id].done >= 0 || steps[id].first_err >= 0;
  endfunction

  function automatic longint max_stamp(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Requests in flight that a load behind step id may keep. Rows of fewer groups than
  // the activation drain takes cycles leave bus time free, one more request per group short.
  function automatic int prefetch_limit(int id);
    int groups;
    groups = ((steps[id].k_gate > steps[id].k_proj) ? steps[id].k_gate : steps[id].k_proj) / LANES;
    if (groups < 1) begin
      groups = 1;
    end
    if (groups >= ACT_CHUNKS) begin
      return 1;
    end
    return 1 + ACT_CHUNKS - groups;
  endfunction

  // Memory model behind op_rd
  int beat_pos;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    op_rd.beat_valid <= 1'b0;
    op_rd.beat_last <= 1'b0;
    op_rd.beat_err <= DE_OK;
    op_rd.req_ready <= ($urandom_range(99) < ready_pct);
    if (!rst_n) begin
      mem_queue.delete();
      beat_pos = 0;
      op_rd.req_ready <= 1'b0;
    end else begin
      if (op_rd.req_valid && op_rd.req_ready) begin
        mem_req_t r;
        int id;
        bit behind;
        id = find_step(op_rd.req.tenant, op_rd.req.slot);
        if (id < 0) begin
          fail("read request of no known step");
        end else begin
          r.step_id = id;
          r.addr = longint'(op_rd.req.addr);
          r.beats = int'(op_rd.req.beats_m1) + 1;
          r.due = cycle + longint'($urandom_range(lat_max, lat_min));
          r.err = DE_OK;
          if ($urandom_range(999) < err_pct) begin
            r.err = ($urandom_range(1) == 0) ? DE_WINDOW : DE_BUS;
          end
          if (r.addr[5:0] != 0 || !op_rd.req.slot_valid) begin
            fail("unaligned or slotless read");
          end
          // A load behind a live running step keeps that step's limit. The check skips
          // the cycles around a done or kill, where the bench and the buffer may disagree
          // on the running step, including the cycle of the report itself, because the
          // scheduler model may or may not have taken it yet within this edge.
          behind = (sched_queue.size() != 0) && (id != sched_queue[0]) &&
              !step.done_valid && !step.kill_valid && (cycle > last_sched_event + 3);
          if (behind && !step_dead(sched_queue[0])) begin
            int limit;
            limit = prefetch_limit(sched_queue[0]);
            if (mem_queue.size() >= limit) begin
              fail($sformatf(
                   "prefetch of step %0d: %0d requests in flight, limit %0d",
                   id,
                   mem_queue.size() + 1,
                   limit
                   ));
            end
            prefetch_checked++;
            if (mem_queue.size() != 0) begin
              prefetch_wide++;
            end
            if (limit == 1) begin
              prefetch_narrow++;
            end
            if (limit > 2 && mem_queue.size() == limit - 1) begin
              prefetch_at_limit++;
            end
          end
          steps[id].beats_requested += r.beats;
          if (steps[id].first_req < 0) begin
            steps[id].first_req = cycle;
          end
          // Every beat must fall in the step's x or h region
          if (!((r.addr >= steps[id].x_addr &&
                 r.addr + 64 * r.beats <= steps[id].x_addr + 64 * steps[id].in_width) ||
                (r.addr >= steps[id].h_addr &&
                 r.addr + 64 * r.beats <= steps[id].h_addr + 64 * steps[id].rec_width))) begin
            fail($sformatf("read outside the operands of step %0d: %h", id, r.addr));
          end
          mem_queue.push_back(r);
        end
      end
      if (mem_queue.size() != 0 && mem_queue[0].due <= cycle && $urandom_range(99) < beat_pct) begin
        mem_req_t r;
        r = mem_queue[0];
        op_rd.beat_valid <= 1'b1;
        op_rd.beat_err   <= r.err;
        for (int s = 0; s < AXI_DATA_W / 8; s++) begin
          op_rd.beat_data[s*8+:8] <= (s < STREAMS) ? mem_byte(r.addr + 64 * beat_pos, s) :
              8'($urandom());
        end
        if (r.err != DE_OK && steps[r.step_id].first_err < 0) begin
          steps[r.step_id].first_err  = cycle;
          steps[r.step_id].err_status = (r.err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
        end
        if (beat_pos == r.beats - 1) begin
          op_rd.beat_last <= 1'b1;
          beat_pos = 0;
          void'(mem_queue.pop_front());
        end else begin
          beat_pos++;
        end
      end
    end
  end

  // Bank writes only follow a delivered beat, so none lands in the cycle after a reset
  bit beat_landing = 1'b0;

  always @(negedge clk) begin
    if (rst_n && u_dut.land_write && !beat_landing) begin
      fail("operand bank write without a delivered beat");
    end
    beat_landing <= rst_n && op_rd.beat_valid && (op_rd.beat_err == DE_OK);
  end

  // Scheduler model: dispatch, kill, check done reports
  int sched_left;

  function automatic int pick_width(int limit, bit odd);
    if (odd) begin
      return $urandom_range(1, (limit > 16) ? 16 * LANES : limit * LANES / 2);
    end
    return LANES * $urandom_range(1, (limit > 16) ? 16 : limit / 2);
  endfunction

  task automatic make_step(output step_t st, input int id);
    int kind;
    int limit;
    bit odd;
    st.id = id;
    kind = big_steps ? 0 : plstm_only ? 1 : $urandom_range(3);
    st.ltype = layer_type_e'(kind);
    limit = MAX_COLS / LANES;
    odd = !big_steps && ($urandom_range(99) < odd_pct);
    if (big_steps) begin
      st.in_width = LANES * (limit / 2);
      st.rec_width = LANES * (limit / 2);
      st.cells = LANES * limit;
    end else begin
      st.in_width = pick_width(limit, odd);
      st.rec_width = pick_width(limit, odd);
      st.cells = odd ? $urandom_range(1, (limit > 16) ? 16 * LANES : limit * LANES) :
          LANES * $urandom_range(1, (limit > 16) ? 16 : limit);
    end
    st.kill_state = KS_NONE;
    if ($urandom_range(99) < state_kill_pct) begin
      st.kill_state = kill_state_e'($urandom_range(KILL_STATES - 1, 1));
    end
    if (st.kill_state == KS_GATE_SINGLE) begin
      st.cells = 1;
    end else if (st.kill_state == KS_PROJ_SINGLE) begin
      st.rec_width = 1;
    end else if (!big_steps && $urandom_range(99) < single_pct) begin
      int pick;
      pick = $urandom_range(2);
      case (pick)
        0: st.cells = 1;
        1: st.rec_width = 1;
        default: begin
          st.cells = 1;
          st.rec_width = 1;
        end
      endcase
    end
    if (st.ltype == LT_FC) begin
      st.rec_width = 0;
    end
    // Row lengths around the activation drain, which set the prefetch limit
    st.k_gate = LANES * $urandom_range(1, ACT_CHUNKS + 1);
    st.k_proj = (st.ltype == LT_PLSTM) ? LANES * $urandom_range(1, ACT_CHUNKS + 1) : 0;
    // A projected layer's recurrent input is its projection
    st.proj = (st.ltype == LT_PLSTM) ? st.rec_width : 0;
    st.x_addr = (longint'($urandom_range(1 << 20)) << 12) | 64'h10_0000_0000;
    st.h_addr = (longint'($urandom_range(1 << 20)) << 12) | 64'h20_0000_0000;
    st.zero_mask = '0;
    if ($urandom_range(2) == 0) begin
      for (int s = 0; s < STREAMS; s++) begin
        st.zero_mask[s] = $urandom_range(1);
      end
    end
    st.kill_at = ($urandom_range(99) < kill_pct) ? $urandom_range(600) : -1;
    st.sent = cycle;
    st.killed = -1;
    st.first_err = -1;
    st.err_status = ST_OK;
    st.done = -1;
    st.gate_half = -1;
    st.proj_half = -1;
    st.beats_requested = 0;
    st.first_req = -1;
    st.ready_at = -1;

    // One engine may lag far behind the other in a phase
    for (int e = 0; e < ENGINES; e++) begin
      read_delay[id][e] = 0;
      proj_delay[id][e] = 0;
      mt_delay[id][e] = $urandom_range(4);
      gate_seen_at[id][e] = -1;
      gate_end_at[id][e] = -1;
      proj_seen_at[id][e] = -1;
      proj_end_at[id][e] = -1;
      mt_last_at[id][e] = -1;
    end
    if ($urandom_range(99) < skew_pct) begin
      int slow;
      slow = $urandom_range(ENGINES - 1);
      read_delay[id][slow] = $urandom_range(2000, 200);
      mt_delay[id][slow] = $urandom_range(600, 100);
      proj_delay[id][$urandom_range(ENGINES-1)] = $urandom_range(2000, 200);
    end
  endtask

  // The step reached its kill point
  function automatic bit at_kill_state(int id);
    bit gate_one;
    bit mt_one;
    bit proj_one;
    bit proj_none;
    gate_one = (gate_end_at[id][0] >= 0) != (gate_end_at[id][1] >= 0);
    mt_one = (mt_last_at[id][0] >= 0) != (mt_last_at[id][1] >= 0);
    proj_one = (proj_end_at[id][0] >= 0) != (proj_end_at[id][1] >= 0);
    proj_none = (proj_end_at[id][0] < 0) && (proj_end_at[id][1] < 0);
    case (steps[id].kill_state)
      KS_GATE_ONE_ENDED: return (gate_units(id) > 1) && gate_one;
      KS_MT_ONE_LAST: return is_plstm(id) && (gate_units(id) > 1) && mt_one;
      KS_PROJ_READING: return (proj_seen_at[id][0] >= 0 || proj_seen_at[id][1] >= 0) && proj_none;
      KS_PROJ_ONE_ENDED: return (proj_units(id) > 1) && proj_one;
      KS_GATE_SINGLE:
      return (gate_units(id) == 1) && (gate_seen_at[id][0] >= 0) && (gate_end_at[id][0] < 0);
      KS_PROJ_SINGLE:
      return (proj_units(id) == 1) && (proj_seen_at[id][0] >= 0) && (proj_end_at[id][0] < 0);
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    step.cmd_valid  <= 1'b0;
    step.kill_valid <= 1'b0;
    if (!rst_n) begin
      sched_queue.delete();
      tag_busy = '0;
    end else begin
      // Done reports in order
      if (step.done_valid || step.kill_valid) begin
        last_sched_event = cycle;
      end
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
          if (want == ST_OK) begin
            longint last_end;
            ok_steps++;
            if (steps[id].beats_requested != steps[id].in_width + steps[id].rec_width) begin
              fail($sformatf("step %0d requested %0d beats", id, steps[id].beats_requested));
            end
            if (steps[id].gate_half < 0) begin
              fail("step reported done without a gate phase");
            end
            // Done only after every engine with units has ended each phase
            last_end = -1;
            for (int e = 0; e < ENGINES; e++) begin
              if (units_of(gate_units(id), e) > 0) begin
                if (gate_end_at[id][e] < 0) begin
                  fail($sformatf("step %0d done before engine %0d ended its gate phase", id, e));
                end
                last_end = max_stamp(last_end, gate_end_at[id][e]);
              end
              if (units_of(proj_units(id), e) > 0) begin
                if (proj_end_at[id][e] < 0) begin
                  fail($sformatf("step %0d done before engine %0d ended its projection", id, e));
                end
                last_end = max_stamp(last_end, proj_end_at[id][e]);
              end
            end
            if (cycle <= last_end + LATENCY) begin
              fail($sformatf("step %0d done %0d cycles after its last end", id, cycle - last_end));
            end
            if (is_plstm(id)) begin
              plstm_ok++;
            end
            if (gate_units(id) == 1) begin
              single_gate_ok++;
              if (is_plstm(id)) begin
                single_mt_ok++;
              end
            end
            if (proj_units(id) == 1) begin
              single_proj_ok++;
            end
            if ((steps[id].in_width % LANES) != 0 || (steps[id].rec_width % LANES) != 0 ||
                (steps[id].cells % LANES) != 0) begin
              odd_ok++;
            end
          end else if (want == ST_ABORTED) begin
            aborted_steps++;
          end else begin
            failed_steps++;
          end
          tag_busy[steps[id].tag] = 1'b0;
          done_count++;
        end
      end

      // Kills, at a random time or at the step's kill point
      for (int i = 0; i < sched_queue.size(); i++) begin
        int id;
        id = sched_queue[i];
        if (steps[id].killed < 0 && steps[id].first_err < 0 && at_kill_state(id)) begin
          step.kill_valid <= 1'b1;
          step.kill_tag   <= steps[id].tag;
          steps[id].killed = cycle;
          kill_hits[steps[id].kill_state]++;
          break;
        end
        if (steps[id].kill_at >= 0 && steps[id].killed < 0 &&
            cycle >= steps[id].sent + steps[id].kill_at) begin
          step.kill_valid <= 1'b1;
          step.kill_tag   <= steps[id].tag;
          steps[id].killed = cycle;
          break;
        end
      end

      // Dispatch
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
          st.tag = TAG_W'(tag);
          st.sent = cycle + 1;
          steps[step_count] = st;
          tag_busy[tag] = 1'b1;
          tag_step[tag] = step_count;
          step.cmd_valid <= 1'b1;
          step.cmd <= '0;
          step.cmd.tag <= st.tag;
          step.cmd.tenant <= TENANT_W'(st.id);
          step.cmd.slot <= SLOT_W'(st.id >> TENANT_W);
          step.cmd.ltype <= st.ltype;
          step.cmd.in_width <= DIM_W'(st.in_width);
          step.cmd.rec_width <= DIM_W'(st.rec_width);
          step.cmd.cells <= DIM_W'(st.cells);
          step.cmd.proj <= DIM_W'(st.proj);
          step.cmd.k_x <= K_W'(st.k_gate / 2);
          step.cmd.k_h <= K_W'(st.k_gate - st.k_gate / 2);
          step.cmd.k_p <= K_W'(st.k_proj);
          step.cmd.x_addr <= AXI_ADDR_W'(st.x_addr);
          step.cmd.h_addr <= AXI_ADDR_W'(st.h_addr);
          step.cmd.zero_mask <= st.zero_mask;
          step.cmd.active_mask <= '1;
          sched_queue.push_back(step_count);
          for (int e = 0; e < ENGINES; e++) begin
            engine_queue[e].push_back(step_count);
          end
          step_count++;
          sched_left--;
        end
      end
    end
  end

  // Array models, one per engine: sweep every column of the running step, then random reads
  typedef enum int {
    M_IDLE,
    M_GATE_WAIT,
    M_GATE_READ,
    M_PROJ_WAIT,
    M_PROJ_READ
  } mac_state_e;

  mac_state_e mac_state[ENGINES];
  int mac_id[ENGINES];
  int mac_reads[ENGINES];
  int mac_done_reads[ENGINES];
  int mac_entries[ENGINES];
  int mac_cols[ENGINES];
  longint mac_start[ENGINES];
  int mac_rot[ENGINES][LANES];
  bit mt_go[ENGINES];

  task automatic start_sweep(int e, int cols, int delay);
    mac_cols[e] = cols;
    mac_entries[e] = ceil_entries(cols);
    mac_done_reads[e] = 0;
    mac_reads[e] = mac_entries[e] + $urandom_range(8);
    mac_start[e] = cycle + delay;
    for (int j = 0; j < LANES; j++) begin
      mac_rot[e][j] = $urandom_range(mac_entries[e] - 1);
    end
  endtask

  function automatic read_check_t next_read(int e, bit proj);
    read_check_t rc;
    rc.step_id = mac_id[e];
    rc.age = 0;
    rc.proj = proj;
    rc.half = proj ? 1'(steps[mac_id[e]].proj_half) : 1'(steps[mac_id[e]].gate_half);
    for (int j = 0; j < LANES; j++) begin
      if (mac_done_reads[e] < mac_entries[e]) begin
        rc.offset[j] = OFFSET_W'((mac_done_reads[e] + mac_rot[e][j]) % mac_entries[e]);
      end else begin
        rc.offset[j] = OFFSET_W'($urandom_range(mac_entries[e] - 1));
      end
    end
    return rc;
  endfunction

  // Columns past the phase's width hold older data and are not checked
  task automatic check_read(int e, read_check_t rc, logic [LANES-1:0][STREAMS-1:0][W8_W-1:0] data);
    int limit;
    limit = rc.proj ? steps[rc.step_id].cells :
        steps[rc.step_id].in_width + steps[rc.step_id].rec_width;
    for (int j = 0; j < LANES; j++) begin
      int col;
      col = int'(rc.offset[j]) * LANES + j;
      if (col < limit) begin
        for (int s = 0; s < STREAMS; s++) begin
          logic [W8_W-1:0] want;
          logic [W8_W-1:0] got;
          want = rc.proj ? mt_image[longint'(rc.step_id)*MAX_COLS+col][s] :
              operand_byte(rc.step_id, col, s);
          got = data[j][s];
          if (got != want) begin
            fail($sformatf(
                 "engine %0d step %0d %s col %0d stream %0d: got %h want %h",
                 e,
                 rc.step_id,
                 rc.proj ? "m_t" : "xh",
                 col,
                 s,
                 got,
                 want
                 ));
          end
          bytes_checked++;
        end
      end
    end
    reads_checked++;
  endtask

  // Next phase of engine e after its gate phase
  function automatic mac_state_e after_gate(int id);
    return is_plstm(id) ? M_PROJ_WAIT : M_IDLE;
  endfunction

  for (genvar e = 0; e < ENGINES; e++) begin : g_array
    always @(posedge clk) begin
      rd[e].rd_valid <= 1'b0;
      rd[e].gate_end <= 1'b0;
      rd[e].proj_end <= 1'b0;
      if (!rst_n) begin
        mac_state[e] = M_IDLE;
        engine_queue[e].delete();
        read_checks[e].delete();
        mt_go[e] = 0;
      end else begin
        int id;

        // Check read data OPREAD_LATENCY cycles after the read
        foreach (read_checks[e][i]) begin
          read_checks[e][i].age++;
        end
        while (read_checks[e].size() != 0 && read_checks[e][0].age == LATENCY + 1) begin
          check_read(e, read_checks[e].pop_front(), rd[e].rd_data);
        end

        id = mac_id[e];
        case (mac_state[e])
          M_IDLE: begin
            if (engine_queue[e].size() != 0) begin
              mac_id[e] = engine_queue[e].pop_front();
              mac_state[e] = M_GATE_WAIT;
            end
          end
          M_GATE_WAIT: begin
            if (step_dead(id)) begin
              mac_state[e] = M_IDLE;
            end else if (units_of(gate_units(id), e) == 0) begin
              // No cell of this engine: no reads, no end, no m_t
              mac_state[e] = after_gate(id);
            end else if (rd[e].gate_ready && rd[e].gate_tag == steps[id].tag) begin
              if (steps[id].gate_half < 0) begin
                steps[id].gate_half = int'(rd[e].gate_half);
                steps[id].ready_at  = cycle;
              end else if (steps[id].gate_half != int'(rd[e].gate_half)) begin
                fail($sformatf("engines see step %0d in different gate halves", id));
              end
              gate_seen_at[id][e] = cycle;
              start_sweep(e, steps[id].in_width + steps[id].rec_width, read_delay[id][e]);
              mt_go[e] = is_plstm(id);
              mac_state[e] = M_GATE_READ;
            end
          end
          M_GATE_READ: begin
            if (step_dead(id)) begin
              mac_state[e] = M_IDLE;
            end else if (cycle >= mac_start[e] && $urandom_range(3) != 0) begin
              read_check_t rc;
              rc = next_read(e, 0);
              rd[e].rd_valid  <= 1'b1;
              rd[e].rd_half   <= rc.half;
              rd[e].rd_offset <= rc.offset;
              read_checks[e].push_back(rc);
              mac_done_reads[e]++;
              if (mac_done_reads[e] == mac_reads[e]) begin
                rd[e].gate_end <= 1'b1;
                rd[e].end_tag  <= steps[id].tag;
                gate_end_at[id][e] = cycle;
                mac_state[e] = after_gate(id);
              end
            end
          end
          M_PROJ_WAIT: begin
            if (step_dead(id)) begin
              mac_state[e] = M_IDLE;
            end else if (units_of(proj_units(id), e) == 0) begin
              mac_state[e] = M_IDLE;
            end else if (rd[e].proj_ready && rd[e].proj_tag == steps[id].tag) begin
              if (steps[id].proj_half < 0) begin
                steps[id].proj_half = int'(rd[e].proj_half);
              end else if (steps[id].proj_half != int'(rd[e].proj_half)) begin
                fail($sformatf("engines see step %0d in different m_t halves", id));
              end
              if (steps[id].proj_half == steps[id].gate_half) begin
                fail("m_t half equals the gate half");
              end
              proj_seen_at[id][e] = cycle;
              start_sweep(e, steps[id].cells, proj_delay[id][e]);
              mac_state[e] = M_PROJ_READ;
            end
          end
          M_PROJ_READ: begin
            if (step_dead(id)) begin
              mac_state[e] = M_IDLE;
            end else if (cycle >= mac_start[e] && $urandom_range(3) != 0) begin
              read_check_t rc;
              rc = next_read(e, 1);
              rd[e].rd_valid  <= 1'b1;
              rd[e].rd_half   <= rc.half;
              rd[e].rd_offset <= rc.offset;
              read_checks[e].push_back(rc);
              mac_done_reads[e]++;
              if (mac_done_reads[e] == mac_reads[e]) begin
                rd[e].proj_end <= 1'b1;
                rd[e].end_tag  <= steps[id].tag;
                proj_end_at[id][e] = cycle;
                mac_state[e] = M_IDLE;
              end
            end
          end
          default: mac_state[e] = M_IDLE;
        endcase
      end
    end
  end

  // m_t writers: engine e writes the columns of its own cells (c mod ENGINES = e) in cell
  // order, with no back-pressure, starting when its array starts the gate phase
  bit mt_run[ENGINES];
  int mt_id[ENGINES];
  int mt_next[ENGINES];
  longint mt_start[ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_writer
    always @(posedge clk) begin
      mwr[e].valid <= 1'b0;
      mwr[e].last  <= 1'b0;
      if (!rst_n) begin
        mt_run[e] = 0;
      end else begin
        if (mt_go[e]) begin
          mt_go[e] = 0;
          mt_run[e] = 1;
          mt_id[e] = mac_id[e];
          mt_next[e] = e;
          mt_start[e] = mac_start[e] + longint'(mt_delay[mac_id[e]][e]);
        end
        if (mt_run[e] && step_dead(mt_id[e])) begin
          mt_run[e] = 0;
        end else if (mt_run[e] && cycle >= mt_start[e] && $urandom_range(2) == 0) begin
          logic [STREAMS-1:0][W8_W-1:0] data;
          int id;
          bit last;
          id = mt_id[e];
          for (int s = 0; s < STREAMS; s++) begin
            data[s] = W8_W'($urandom());
          end
          last = mt_next[e] + ENGINES >= steps[id].cells;
          mt_image[longint'(id)*MAX_COLS+mt_next[e]] = data;
          mwr[e].valid <= 1'b1;
          mwr[e].tag   <= steps[id].tag;
          mwr[e].col   <= COL_W'(mt_next[e]);
          mwr[e].data  <= data;
          mwr[e].last  <= last;
          mt_next[e] += ENGINES;
          if (last) begin
            mt_last_at[id][e] = cycle;
            mt_run[e] = 0;
          end
        end
      end
    end
  end

  // Monitors of the array ports: a ready is held until the engine's end pulse and drops
  // only after it or a cycle after a kill, it never shows a phase the engine has no unit
  // in, and proj_ready waits for the last m_t of every engine
  bit gate_ready_q[ENGINES];
  bit proj_ready_q[ENGINES];
  logic [TAG_W-1:0] gate_tag_q[ENGINES];
  logic [TAG_W-1:0] proj_tag_q[ENGINES];
  bit gate_end_q[ENGINES];
  bit proj_end_q[ENGINES];
  logic [TAG_W-1:0] end_tag_q[ENGINES];
  bit kill_q;
  logic [TAG_W-1:0] kill_tag_q;

  always @(posedge clk) begin
    kill_q <= rst_n && step.kill_valid;
    kill_tag_q <= step.kill_tag;
    if (rst_n && mwr[0].valid && mwr[1].valid) begin
      dual_mt_writes++;
    end
    if (rst_n && rd[0].rd_valid && rd[1].rd_valid && (rd[0].rd_half == rd[1].rd_half) &&
        (rd[0].rd_offset != rd[1].rd_offset)) begin
      dual_reads++;
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_monitor
    always @(posedge clk) begin
      gate_ready_q[e] <= rst_n && rd[e].gate_ready;
      proj_ready_q[e] <= rst_n && rd[e].proj_ready;
      gate_tag_q[e] <= rd[e].gate_tag;
      proj_tag_q[e] <= rd[e].proj_tag;
      gate_end_q[e] <= rst_n && rd[e].gate_end;
      proj_end_q[e] <= rst_n && rd[e].proj_end;
      end_tag_q[e] <= rd[e].end_tag;
      if (rst_n && tag_busy[rd[e].gate_tag] && rd[e].gate_ready) begin
        int id;
        id = tag_step[rd[e].gate_tag];
        if (units_of(gate_units(id), e) == 0) begin
          fail($sformatf("engine %0d sees gate_ready of step %0d with no cell for it", e, id));
        end
      end
      if (rst_n && tag_busy[rd[e].proj_tag] && rd[e].proj_ready) begin
        int id;
        id = tag_step[rd[e].proj_tag];
        if (units_of(proj_units(id), e) == 0) begin
          fail($sformatf("engine %0d sees proj_ready of step %0d with no row for it", e, id));
        end
        for (int w = 0; w < ENGINES; w++) begin
          bit written;
          written = (mt_last_at[id][w] >= 0) && (mt_last_at[id][w] < cycle);
          if ((units_of(gate_units(id), w) > 0) && !written) begin
            fail($sformatf("proj_ready of step %0d before the last m_t of engine %0d", id, w));
          end
        end
      end
      if (rst_n && gate_ready_q[e] && !(rd[e].gate_ready && rd[e].gate_tag == gate_tag_q[e]) &&
          !(gate_end_q[e] && end_tag_q[e] == gate_tag_q[e]) &&
          !(kill_q && kill_tag_q == gate_tag_q[e])) begin
        fail($sformatf("engine %0d gate_ready of tag %0d dropped early", e, gate_tag_q[e]));
      end
      if (rst_n && proj_ready_q[e] && !(rd[e].proj_ready && rd[e].proj_tag == proj_tag_q[e]) &&
          !(proj_end_q[e] && end_tag_q[e] == proj_tag_q[e]) &&
          !(kill_q && kill_tag_q == proj_tag_q[e])) begin
        fail($sformatf("engine %0d proj_ready of tag %0d dropped early", e, proj_tag_q[e]));
      end
    end
  end

  // Ends of one engine well before the other's
  always @(posedge clk) begin
    if (rst_n && step.done_valid && sched_queue.size() != 0) begin
      int id;
      id = sched_queue[0];
      if (gate_end_at[id][0] >= 0 && gate_end_at[id][1] >= 0 &&
          (gate_end_at[id][0] - gate_end_at[id][1] > 100 ||
           gate_end_at[id][1] - gate_end_at[id][0] > 100)) begin
        late_gate_ends++;
      end
      if (mt_last_at[id][0] >= 0 && mt_last_at[id][1] >= 0 &&
          (mt_last_at[id][0] - mt_last_at[id][1] > 100 ||
           mt_last_at[id][1] - mt_last_at[id][0] > 100)) begin
        late_mt_lasts++;
      end
      if (proj_end_at[id][0] >= 0 && proj_end_at[id][1] >= 0 &&
          (proj_end_at[id][0] - proj_end_at[id][1] > 100 ||
           proj_end_at[id][1] - proj_end_at[id][0] > 100)) begin
        late_proj_ends++;
      end
    end
  end

  // Sequences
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

  task automatic set_knobs(int ready, int beat, int lmin, int lmax, int err, int kill);
    ready_pct = ready;
    beat_pct  = beat;
    lat_min   = lmin;
    lat_max   = lmax;
    err_pct   = err;
    kill_pct  = kill;
  endtask

  task automatic set_shapes(int odd, int single, int skew, int state_kill);
    odd_pct = odd;
    single_pct = single;
    skew_pct = skew;
    state_kill_pct = state_kill;
  endtask

  longint load_cycles;
  int overlapped;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    step.cmd_valid = 1'b0;
    step.kill_valid = 1'b0;
    rd[0].rd_valid = 1'b0;
    rd[0].gate_end = 1'b0;
    rd[0].proj_end = 1'b0;
    rd[1].rd_valid = 1'b0;
    rd[1].gate_end = 1'b0;
    rd[1].proj_end = 1'b0;
    mwr[0].valid = 1'b0;
    mwr[1].valid = 1'b0;
    op_rd.beat_valid = 1'b0;
    plstm_only = 0;
    big_steps = 0;
    overlapped = 0;
    last_sched_event = 0;
    set_knobs(70, 70, 4, 60, 0, 0);
    set_shapes(0, 0, 0, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed steps, random latency and back-pressure
    run_steps(60);

    // Back-to-back projected steps
    plstm_only = 1;
    run_steps(12);
    for (int i = step_count - 12; i < step_count - 1; i++) begin
      if (steps[i+1].first_req >= 0 && steps[i+1].first_req < steps[i].done - 4) begin
        overlapped++;
        if (steps[i+1].gate_half == steps[i].proj_half) begin
          fail("next projected step loaded into the m_t half");
        end
      end
    end
    if (overlapped < 3) begin
      fail($sformatf("only %0d projected steps loaded during the step before", overlapped));
    end
    plstm_only = 0;

    // Kills and DMA errors
    set_knobs(70, 70, 4, 200, 60, 30);
    run_steps(60);

    // Full-size loads at a fixed latency of 256 cycles
    set_knobs(100, 100, 256, 256, 0, 0);
    big_steps = 1;
    run_steps(1);
    big_steps   = 0;
    load_cycles = steps[step_count-1].ready_at - steps[step_count-1].sent;
    $display("load of %0d columns at latency 256: %0d cycles", MAX_COLS, load_cycles);
    if (load_cycles > MAX_COLS + 256 + 32) begin
      fail("full-size load too slow");
    end

    // Reset in mid-traffic, then carry on
    set_knobs(70, 70, 4, 100, 0, 0);
    plstm_only = 1;
    sched_left = 6;
    repeat (1500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    sched_left = 0;
    done_count = step_count;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    plstm_only = 0;
    run_steps(30);

    // Widths and cell counts that are not multiples of LANES
    set_shapes(100, 0, 0, 0);
    run_steps(40);

    // One engine far behind the other in each phase, mostly projected steps
    set_shapes(30, 0, 100, 0);
    plstm_only = 1;
    run_steps(16);
    plstm_only = 0;
    run_steps(8);

    // Phases with a single unit, where engine 1 has none
    set_shapes(30, 100, 30, 0);
    run_steps(30);
    plstm_only = 1;
    run_steps(20);
    plstm_only = 0;

    // Kills at each of these points
    set_knobs(70, 70, 4, 100, 0, 0);
    set_shapes(30, 30, 70, 100);
    plstm_only = 1;
    run_steps(60);
    plstm_only = 0;
    run_steps(30);
    set_shapes(0, 0, 0, 0);

    if (ok_steps < 160 || aborted_steps == 0 || failed_steps == 0 || plstm_ok < 40 ||
        reads_checked < 1000) begin
      fail($sformatf(
           "too little coverage: ok %0d aborted %0d failed %0d plstm %0d reads %0d",
           ok_steps,
           aborted_steps,
           failed_steps,
           plstm_ok,
           reads_checked
           ));
    end
    if (dual_reads < 1000 || dual_mt_writes < 100 || late_gate_ends < 5 || late_mt_lasts < 5 ||
        late_proj_ends < 5 || single_gate_ok < 5 || single_mt_ok < 3 || single_proj_ok < 3 ||
        odd_ok < 20) begin
      fail($sformatf(
           {
             "too little two-engine coverage: dual reads %0d, dual m_t %0d, ",
             "late ends %0d %0d %0d, single units %0d %0d %0d, odd shapes %0d"
           },
           dual_reads,
           dual_mt_writes,
           late_gate_ends,
           late_mt_lasts,
           late_proj_ends,
           single_gate_ok,
           single_mt_ok,
           single_proj_ok,
           odd_ok
           ));
    end
    // Prefetches behind short rows keep more than one request only at full size
    if (prefetch_checked < 100 || prefetch_narrow == 0 ||
        ((ACT_CHUNKS > 1) != (prefetch_wide != 0)) ||
        ((ACT_CHUNKS > 2) != (prefetch_at_limit != 0))) begin
      fail($sformatf(
           "prefetch coverage: %0d checked, %0d behind long rows, %0d widened, %0d at a limit past 2",
           prefetch_checked,
           prefetch_narrow,
           prefetch_wide,
           prefetch_at_limit
           ));
    end
    for (int k = 1; k < KILL_STATES; k++) begin
      if (kill_hits[k] == 0) begin
        fail($sformatf("no kill at point %s", kill_state_e'(k)));
      end
    end
    $display("steps ok %0d (projected %0d), aborted %0d, failed %0d; reads %0d, bytes %0d",
             ok_steps, plstm_ok, aborted_steps, failed_steps, reads_checked, bytes_checked);
    $display("same-cycle reads of one half %0d, m_t pairs %0d; late ends gate %0d m_t %0d proj %0d",
             dual_reads, dual_mt_writes, late_gate_ends, late_mt_lasts, late_proj_ends);
    $display("single-unit steps gate %0d m_t %0d proj %0d; odd shapes %0d", single_gate_ok,
             single_mt_ok, single_proj_ok, odd_ok);
    $display(
        "prefetch requests checked %0d, behind long rows %0d, widened %0d, at a limit past 2 %0d",
        prefetch_checked, prefetch_narrow, prefetch_wide, prefetch_at_limit);
    $display("kills at points: %0d %0d %0d %0d %0d %0d", kill_hits[1], kill_hits[2], kill_hits[3],
             kill_hits[4], kill_hits[5], kill_hits[6]);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS opbuf");
    $finish;
  end

endmodule
