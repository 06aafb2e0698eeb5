// Operand buffer unit test with memory, array, m_t writer and scheduler models
module tb_opbuf;
  import bnp_pkg::*;

  localparam int LATENCY = 2;
  localparam int WATCHDOG = 4_000_000;
  localparam int MAX_STEPS = 512;

  typedef struct {
    int id;
    logic [TAG_W-1:0] tag;
    layer_type_e ltype;
    int in_width;
    int rec_width;
    int cells;
    longint x_addr;
    longint h_addr;
    logic [STREAMS-1:0] zero_mask;
    int kill_at;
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
  bnp_opread_if rd ();
  bnp_mwr_if mwr ();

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

  // Scoreboard
  step_t steps[MAX_STEPS];
  int step_count;
  int done_count;
  int sched_queue[$];
  int mac_queue[$];
  logic [3:0] tag_busy;
  mem_req_t mem_queue[$];
  read_check_t read_checks[$];
  logic [STREAMS-1:0][W8_W-1:0] mt_image[longint];
  int errors;
  int reads_checked;
  int bytes_checked;
  int ok_steps;
  int aborted_steps;
  int failed_steps;
  int plstm_ok;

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

  task automatic fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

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
  int kill_queue [$];

  task automatic make_step(output step_t st, input int id);
    int kind;
    int limit;
    st.id = id;
    kind = big_steps ? 0 : plstm_only ? 1 : $urandom_range(3);
    st.ltype = layer_type_e'(kind);
    limit = MAX_COLS / LANES;
    if (big_steps) begin
      st.in_width = LANES * (limit / 2);
      st.rec_width = LANES * (limit / 2);
      st.cells = LANES * limit;
    end else begin
      st.in_width = LANES * $urandom_range(1, (limit > 16) ? 16 : limit / 2);
      st.rec_width = LANES * $urandom_range(1, (limit > 16) ? 16 : limit / 2);
      st.cells = LANES * $urandom_range(1, (limit > 16) ? 16 : limit);
    end
    if (st.ltype == LT_FC) begin
      st.rec_width = 0;
    end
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
  endtask

  always @(posedge clk) begin
    step.cmd_valid  <= 1'b0;
    step.kill_valid <= 1'b0;
    if (!rst_n) begin
      sched_queue.delete();
      tag_busy = '0;
    end else begin
      // Done reports in order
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
            ok_steps++;
            if (steps[id].beats_requested != steps[id].in_width + steps[id].rec_width) begin
              fail($sformatf("step %0d requested %0d beats", id, steps[id].beats_requested));
            end
            if (steps[id].gate_half < 0) begin
              fail("step reported done without a gate phase");
            end
            if (steps[id].ltype == LT_PLSTM) begin
              plstm_ok++;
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

      // Kills
      for (int i = 0; i < sched_queue.size(); i++) begin
        int id;
        id = sched_queue[i];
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
          step.cmd_valid <= 1'b1;
          step.cmd <= '0;
          step.cmd.tag <= st.tag;
          step.cmd.tenant <= TENANT_W'(st.id);
          step.cmd.slot <= SLOT_W'(st.id >> TENANT_W);
          step.cmd.ltype <= st.ltype;
          step.cmd.in_width <= DIM_W'(st.in_width);
          step.cmd.rec_width <= DIM_W'(st.rec_width);
          step.cmd.cells <= DIM_W'(st.cells);
          step.cmd.proj <= DIM_W'((st.ltype == LT_PLSTM) ? st.rec_width : 0);
          step.cmd.x_addr <= AXI_ADDR_W'(st.x_addr);
          step.cmd.h_addr <= AXI_ADDR_W'(st.h_addr);
          step.cmd.zero_mask <= st.zero_mask;
          step.cmd.active_mask <= '1;
          sched_queue.push_back(step_count);
          mac_queue.push_back(step_count);
          step_count++;
          sched_left--;
        end
      end
    end
  end

  // Array model: sweep every column of the running step, then random reads
  typedef enum int {
    M_IDLE,
    M_GATE_WAIT,
    M_GATE_READ,
    M_PROJ_WAIT,
    M_PROJ_READ
  } mac_state_e;

  mac_state_e mac_state;
  int mac_id;
  int mac_reads;
  int mac_done_reads;
  int mac_entries;
  int mac_rot[LANES];
  int mt_next;
  bit mt_run;

  function automatic bit step_dead(int id);
    return steps[id].killed >= 0 || steps[id].done >= 0 || steps[id].first_err >= 0;
  endfunction

  task automatic start_sweep(int entries);
    mac_entries = entries;
    mac_done_reads = 0;
    mac_reads = entries + $urandom_range(8);
    for (int j = 0; j < LANES; j++) begin
      mac_rot[j] = $urandom_range(entries - 1);
    end
  endtask

  task automatic issue_read(bit proj, bit last);
    read_check_t rc;
    rc.step_id = mac_id;
    rc.age = 0;
    rc.proj = proj;
    rc.half = proj ? rd.proj_half : rd.gate_half;
    for (int j = 0; j < LANES; j++) begin
      if (mac_done_reads < mac_entries) begin
        rc.offset[j] = OFFSET_W'((mac_done_reads + mac_rot[j]) % mac_entries);
      end else begin
        rc.offset[j] = OFFSET_W'($urandom_range(mac_entries - 1));
      end
    end
    rd.rd_valid  <= 1'b1;
    rd.rd_half   <= rc.half;
    rd.rd_offset <= rc.offset;
    read_checks.push_back(rc);
    mac_done_reads++;
    if (last) begin
      if (proj) begin
        rd.proj_end <= 1'b1;
      end else begin
        rd.gate_end <= 1'b1;
      end
      rd.end_tag <= steps[mac_id].tag;
    end
  endtask

  always @(posedge clk) begin
    rd.rd_valid <= 1'b0;
    rd.gate_end <= 1'b0;
    rd.proj_end <= 1'b0;
    if (!rst_n) begin
      mac_state <= M_IDLE;
      mac_queue.delete();
      read_checks.delete();
      mt_run = 0;
    end else begin
      // Check read data OPREAD_LATENCY cycles after the read
      foreach (read_checks[i]) begin
        read_checks[i].age++;
      end
      while (read_checks.size() != 0 && read_checks[0].age == LATENCY + 1) begin
        read_check_t rc;
        rc = read_checks.pop_front();
        for (int j = 0; j < LANES; j++) begin
          int col;
          col = int'(rc.offset[j]) * LANES + j;
          for (int s = 0; s < STREAMS; s++) begin
            logic [W8_W-1:0] want;
            want = rc.proj ? mt_image[longint'(rc.step_id)*MAX_COLS+col][s] :
                operand_byte(rc.step_id, col, s);
            if (rd.rd_data[j][s] != want) begin
              fail($sformatf(
                   "step %0d %s col %0d stream %0d: got %h want %h",
                   rc.step_id,
                   rc.proj ? "m_t" : "xh",
                   col,
                   s,
                   rd.rd_data[j][s],
                   want
                   ));
            end
            bytes_checked++;
          end
        end
        reads_checked++;
      end

      case (mac_state)
        M_IDLE: begin
          if (mac_queue.size() != 0) begin
            mac_id = mac_queue.pop_front();
            mac_state <= M_GATE_WAIT;
          end
        end
        M_GATE_WAIT: begin
          if (step_dead(mac_id)) begin
            mac_state <= M_IDLE;
          end else if (rd.gate_ready && rd.gate_tag == steps[mac_id].tag) begin
            steps[mac_id].gate_half = int'(rd.gate_half);
            steps[mac_id].ready_at  = cycle;
            start_sweep((steps[mac_id].in_width + steps[mac_id].rec_width) / LANES);
            if (steps[mac_id].ltype == LT_PLSTM) begin
              mt_run  = 1;
              mt_next = 0;
            end
            mac_state <= M_GATE_READ;
          end
        end
        M_GATE_READ: begin
          if (step_dead(mac_id)) begin
            mac_state <= M_IDLE;
            mt_run = 0;
          end else if ($urandom_range(3) != 0) begin
            issue_read(0, mac_done_reads == mac_reads - 1);
            if (mac_done_reads == mac_reads) begin
              mac_state <= (steps[mac_id].ltype == LT_PLSTM) ? M_PROJ_WAIT : M_IDLE;
            end
          end
        end
        M_PROJ_WAIT: begin
          if (step_dead(mac_id)) begin
            mac_state <= M_IDLE;
            mt_run = 0;
          end else if (rd.proj_ready && rd.proj_tag == steps[mac_id].tag) begin
            steps[mac_id].proj_half = int'(rd.proj_half);
            if (steps[mac_id].proj_half == steps[mac_id].gate_half) begin
              fail("m_t half equals the gate half");
            end
            if (mt_run) begin
              fail("proj_ready before the last m_t");
            end
            start_sweep(steps[mac_id].cells / LANES);
            mac_state <= M_PROJ_READ;
          end
        end
        M_PROJ_READ: begin
          if (step_dead(mac_id)) begin
            mac_state <= M_IDLE;
          end else if ($urandom_range(3) != 0) begin
            issue_read(1, mac_done_reads == mac_reads - 1);
            if (mac_done_reads == mac_reads) begin
              mac_state <= M_IDLE;
            end
          end
        end
        default: mac_state <= M_IDLE;
      endcase
    end
  end

  // m_t writer: whole columns in cell order, no back-pressure
  always @(posedge clk) begin
    mwr.valid <= 1'b0;
    mwr.last  <= 1'b0;
    if (rst_n && mt_run && $urandom_range(2) == 0) begin
      if (step_dead(mac_id)) begin
        mt_run = 0;
      end else begin
        logic [STREAMS-1:0][W8_W-1:0] data;
        for (int s = 0; s < STREAMS; s++) begin
          data[s] = W8_W'($urandom());
        end
        mt_image[longint'(mac_id)*MAX_COLS+mt_next] = data;
        mwr.valid <= 1'b1;
        mwr.tag   <= steps[mac_id].tag;
        mwr.col   <= COL_W'(mt_next);
        mwr.data  <= data;
        mwr.last  <= (mt_next == steps[mac_id].cells - 1);
        mt_next++;
        if (mt_next == steps[mac_id].cells) begin
          mt_run = 0;
        end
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

  longint load_cycles;
  int overlapped;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    step.cmd_valid = 1'b0;
    step.kill_valid = 1'b0;
    rd.rd_valid = 1'b0;
    rd.gate_end = 1'b0;
    rd.proj_end = 1'b0;
    mwr.valid = 1'b0;
    op_rd.beat_valid = 1'b0;
    plstm_only = 0;
    big_steps = 0;
    overlapped = 0;
    set_knobs(70, 70, 4, 60, 0, 0);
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

    if (ok_steps < 80 || aborted_steps == 0 || failed_steps == 0 || plstm_ok < 12 ||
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
    $display("steps ok %0d (projected %0d), aborted %0d, failed %0d; reads %0d, bytes %0d",
             ok_steps, plstm_ok, aborted_steps, failed_steps, reads_checked, bytes_checked);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS opbuf");
    $finish;
  end

endmodule
