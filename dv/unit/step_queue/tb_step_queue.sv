// Step command queue unit test against a model of the step protocol
module tb_step_queue;
  import bnp_pkg::*;

  localparam int COMMANDS = 40_000;
  localparam int WATCHDOG = 2_000_000;
  // A step whose work is over must be reported within this many cycles
  localparam int REPORT_LIMIT = 3;
  localparam int PHASE_CYCLES = 3000;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    layer_type_e ltype;
    logic [AXI_ADDR_W-1:0] x_addr;
  } payload_t;

  typedef struct {
    int id;
    logic [TAG_W-1:0] tag;
    payload_t payload;
    longint pushed;
    longint kill_at;
    longint error_at;
    status_e error_status;
    longint finish_at;
    bit finish_level;
    int work;
    int busy;
    longint idle_at;
  } command_t;

  logic clk;
  logic rst_n;
  longint cycle = 0;
  int errors;

  bnp_step_if step ();

  payload_t cmd_payload;
  logic [1:0] finish;
  logic [1:0] idle;
  logic [1:0] error_valid;
  status_e [1:0] error_status;
  logic head;
  logic push;
  logic push_index;
  logic pop;
  logic [1:0] entry_valid;
  logic [1:0][TAG_W-1:0] entry_tag;
  payload_t [1:0] entry_payload;
  logic [1:0] entry_drop;
  logic [1:0] kill_hit;

  bnp_step_queue #(
      .payload_t(payload_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_payload),
      .finish(finish),
      .idle(idle),
      .error_valid(error_valid),
      .error_status(error_status),
      .head(head),
      .push(push),
      .push_index(push_index),
      .pop(pop),
      .entry_valid(entry_valid),
      .entry_tag(entry_tag),
      .entry_payload(entry_payload),
      .entry_drop(entry_drop),
      .kill_hit(kill_hit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Kill match, against the inputs of the cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        if (kill_hit[e] != (step.kill_valid && entry_valid[e] && (entry_tag[e] == step.kill_tag)))
        begin
          fail($sformatf("kill_hit[%0d] %0d", e, kill_hit[e]));
        end
      end
    end
  end

  // Model state: commands owed a done, oldest first
  command_t owed[$];
  int sent;
  int reported;
  int ready_for;

  // Rates of the current phase, in parts per thousand
  int cmd_rate;
  int kill_rate;
  int error_rate;
  int finish_rate;
  int junk_rate;

  // Outcome counts
  int count_ok;
  int count_aborted;
  int count_error;
  int count_kill_on_push;
  int count_stale_kill;
  int count_late_kill;
  int count_kill_after_finish;
  int count_both_full;

  task automatic fail(input string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit tag_owed(input logic [TAG_W-1:0] tag);
    foreach (owed[i]) begin
      if (owed[i].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit dropped_by(input command_t c, input longint limit);
    return ((c.kill_at >= 0) && (c.kill_at <= limit)) || ((c.error_at >= 0) && (c.error_at <= limit));
  endfunction

  // Statuses the done of c may carry when it arrives in cycle `now`. Events in the
  // cycle before the done came with the decision to report and may or may not count.
  function automatic bit status_allowed(input command_t c, input longint now, input status_e got);
    longint bound;
    bit kill_bound;
    bit error_bound;
    bit kill_late;
    bit error_late;
    bound = now - 2;
    kill_bound = (c.kill_at >= 0) && (c.kill_at <= bound);
    error_bound = (c.error_at >= 0) && (c.error_at <= bound);
    kill_late = c.kill_at == now - 1;
    error_late = c.error_at == now - 1;

    if (error_bound && (!kill_bound || (c.error_at < c.kill_at))) begin
      return got == c.error_status;
    end
    if (error_bound && (c.error_at == c.kill_at)) begin
      return (got == c.error_status) || (got == ST_ABORTED);
    end
    if (kill_bound) begin
      return (got == ST_ABORTED) || (error_bound && (got == c.error_status));
    end
    if (got == ST_OK) begin
      return 1'b1;
    end
    return (kill_late && (got == ST_ABORTED)) || (error_late && (got == c.error_status));
  endfunction

  // The oldest command is over: finished, or dropped and idle
  function automatic bit oldest_over();
    if (owed.size() == 0) begin
      return 1'b0;
    end
    if (dropped_by(owed[0], cycle - 1)) begin
      return (owed[0].idle_at >= 0) && (owed[0].idle_at <= cycle);
    end
    return (owed[0].finish_at >= 0) && (owed[0].finish_at <= cycle);
  endfunction

  function automatic int entry_of(input logic [TAG_W-1:0] tag);
    int found;
    found = -1;
    for (int e = 0; e < 2; e++) begin
      if (entry_valid[e] && (entry_tag[e] == tag)) begin
        if (found >= 0) begin
          return -2;
        end
        found = e;
      end
    end
    return found;
  endfunction

  function automatic step_cmd_t random_cmd();
    logic [$bits(step_cmd_t)+31:0] noise;
    for (int b = 0; b < $bits(step_cmd_t); b += 32) begin
      noise[b+:32] = $urandom;
    end
    return step_cmd_t'(noise[$bits(step_cmd_t)-1:0]);
  endfunction

  // Checks on the outputs of the cycle, before new inputs are driven
  task automatic check_outputs();
    int queued;
    if (step.done_valid) begin
      if (owed.size() == 0) begin
        fail($sformatf("done for tag %0d with nothing owed", step.done_tag));
      end else begin
        command_t c;
        c = owed.pop_front();
        if (step.done_tag != c.tag) begin
          fail($sformatf("done tag %0d, expected %0d (command %0d)", step.done_tag, c.tag, c.id));
        end
        if (!status_allowed(c, cycle, step.done_status)) begin
          fail($sformatf(
               "command %0d: status %s (kill %0d, error %0d %s, finish %0d)",
               c.id,
               step.done_status.name(),
               c.kill_at,
               c.error_at,
               c.error_status.name(),
               c.finish_at
               ));
        end
        if (step.done_status == ST_OK) begin
          if ((c.finish_at < 0) || (c.finish_at > cycle - 1)) begin
            fail($sformatf(
                 "command %0d reported OK before its finish (%0d, pushed %0d)",
                 c.id,
                 c.finish_at,
                 c.pushed
                 ));
          end
          count_ok++;
        end else begin
          if (dropped_by(c, cycle - 2) && ((c.idle_at < 0) || (c.idle_at > cycle - 1))) begin
            fail($sformatf("command %0d reported while the unit still held it", c.id));
          end
          if (step.done_status == ST_ABORTED) begin
            count_aborted++;
          end else begin
            count_error++;
          end
        end
        if ((c.kill_at >= 0) && (c.finish_at >= 0) && (c.kill_at > c.finish_at)) begin
          count_kill_after_finish++;
        end
        if (c.kill_at == cycle - 1) begin
          count_late_kill++;
        end
        reported++;
        ready_for = 0;
      end
    end

    if (oldest_over()) begin
      ready_for++;
      if (ready_for > REPORT_LIMIT) begin
        fail($sformatf("command %0d is over but not reported", owed[0].id));
        ready_for = 0;
      end
    end else begin
      ready_for = 0;
    end

    // Room: a unit with fewer than two commands queued takes another
    queued = owed.size();
    if (step.cmd_ready != (queued < 2)) begin
      fail($sformatf("cmd_ready %0d with %0d commands queued", step.cmd_ready, queued));
    end
    if (queued == 2) begin
      count_both_full++;
    end

    // Queued commands: own fields, drop state and kill match
    foreach (owed[i]) begin
      int e;
      e = entry_of(owed[i].tag);
      if (e == -2) begin
        fail($sformatf("tag %0d held twice", owed[i].tag));
      end else if (e >= 0) begin
        if (entry_payload[e] != owed[i].payload) begin
          fail($sformatf(
               "command %0d: payload %h, expected %h", owed[i].id, entry_payload[e], owed[i].payload
               ));
        end
        if (entry_drop[e] != dropped_by(owed[i], cycle - 1)) begin
          fail($sformatf("command %0d: entry_drop %0d", owed[i].id, entry_drop[e]));
        end
      end else begin
        fail($sformatf("command %0d is owed but not queued", owed[i].id));
      end
    end
  endtask

  // Stimulus for one cycle: scheduler side, then the unit's events
  task automatic drive();
    command_t c;
    step_cmd_t cmd;
    bit pushing;
    logic [TAG_W-1:0] free_tags[$];
    logic [1:0] finish_next;
    logic [1:0] idle_next;
    logic [1:0] error_next;
    status_e [1:0] error_status_next;
    logic kill_next;
    logic [TAG_W-1:0] kill_tag_next;

    pushing = 1'b0;
    kill_next = 1'b0;
    kill_tag_next = step.kill_tag;

    for (int t = 0; t < (1 << TAG_W); t++) begin
      if (!tag_owed(TAG_W'(t))) begin
        free_tags.push_back(TAG_W'(t));
      end
    end

    if ((sent < COMMANDS) && step.cmd_ready && (free_tags.size() != 0) && ($urandom_range(
            999
        ) < cmd_rate)) begin
      c.id = sent;
      c.tag = free_tags[$urandom_range(free_tags.size()-1)];
      c.payload.tenant = TENANT_W'($urandom);
      c.payload.ltype = layer_type_e'($urandom_range(3));
      c.payload.x_addr = {$urandom, $urandom};
      c.pushed = cycle;
      c.kill_at = -1;
      c.error_at = -1;
      c.error_status = ST_OK;
      c.finish_at = -1;
      c.finish_level = $urandom_range(1);
      c.work = $urandom_range(12);
      c.busy = $urandom_range(6);
      c.idle_at = -1;
      cmd = random_cmd();
      cmd.tag = c.tag;
      cmd.tenant = c.payload.tenant;
      cmd.ltype = c.payload.ltype;
      cmd.x_addr = c.payload.x_addr;
      step.cmd <= cmd;
      cmd_payload <= c.payload;
      owed.push_back(c);
      sent++;
      pushing = 1'b1;
    end else begin
      step.cmd <= random_cmd();
      cmd_payload <= payload_t'({$urandom, $urandom, $urandom});
    end

    // Kills: of an owed command, of the command just given, or of a tag nobody holds
    if ($urandom_range(999) < kill_rate) begin
      int pick;
      pick = $urandom_range(owed.size() + 1);
      if (pick < owed.size()) begin
        kill_next = 1'b1;
        kill_tag_next = owed[pick].tag;
        if (owed[pick].kill_at < 0) begin
          owed[pick].kill_at = cycle;
        end
        if (pushing && (pick == owed.size() - 1)) begin
          count_kill_on_push++;
        end
      end else if (free_tags.size() > (pushing ? 1 : 0)) begin
        logic [TAG_W-1:0] stale;
        stale = free_tags[$urandom_range(free_tags.size()-1)];
        if (!tag_owed(stale)) begin
          kill_next = 1'b1;
          kill_tag_next = stale;
          count_stale_kill++;
        end
      end
    end

    // The unit: events for commands in their entries, noise on empty entries
    for (int e = 0; e < 2; e++) begin
      finish_next[e] = ($urandom_range(999) < junk_rate);
      idle_next[e] = $urandom_range(1);
      error_next[e] = ($urandom_range(999) < junk_rate);
      error_status_next[e] = status_e'($urandom_range(2, 4));
    end

    foreach (owed[i]) begin
      int e;
      e = entry_of(owed[i].tag);
      if (e >= 0) begin
        bit dropped;
        dropped = dropped_by(owed[i], cycle - 1);
        if (dropped) begin
          if (owed[i].busy > 0) begin
            owed[i].busy--;
            idle_next[e] = 1'b0;
          end else begin
            idle_next[e] = 1'b1;
            if (owed[i].idle_at < 0) begin
              owed[i].idle_at = cycle;
            end
          end
        end else begin
          idle_next[e] = $urandom_range(1);
        end
        finish_next[e] = 1'b0;
        error_next[e]  = 1'b0;
        if (owed[i].finish_at >= 0) begin
          finish_next[e] = owed[i].finish_level;
        end else if (!dropped) begin
          if (owed[i].work > 0) begin
            owed[i].work--;
          end else if ($urandom_range(999) < finish_rate) begin
            finish_next[e] = 1'b1;
            owed[i].finish_at = cycle;
          end
        end
        // Errors can go on arriving after a drop, from beats still in flight
        if ((owed[i].finish_at < 0) && ($urandom_range(999) < error_rate)) begin
          status_e raised;
          raised = status_e'($urandom_range(2, 4));
          error_next[e] = 1'b1;
          error_status_next[e] = raised;
          if (owed[i].error_at < 0) begin
            owed[i].error_at = cycle;
            owed[i].error_status = raised;
          end
        end
      end
    end

    step.cmd_valid <= pushing;
    step.kill_valid <= kill_next;
    step.kill_tag <= kill_tag_next;
    finish <= finish_next;
    idle <= idle_next;
    error_valid <= error_next;
    error_status <= error_status_next;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    errors = 0;
    sent = 0;
    reported = 0;
    ready_for = 0;
    rst_n = 1'b0;
    step.cmd_valid = 1'b0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    step.cmd = '0;
    finish = '0;
    idle = '0;
    error_valid = '0;
    error_status = {ST_OK, ST_OK};
    cmd_payload = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;

    while ((reported < COMMANDS) && (cycle < WATCHDOG)) begin
      if ((cycle % PHASE_CYCLES == 0) || (cmd_rate == 0)) begin
        cmd_rate = $urandom_range(1000, 100);
        kill_rate = ($urandom_range(3) == 0) ? 0 : $urandom_range(150);
        error_rate = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
        finish_rate = $urandom_range(1000, 50);
        junk_rate = $urandom_range(500);
      end
      @(negedge clk);
      check_outputs();
      drive();
    end

    $display("commands %0d: ok %0d, aborted %0d, own error %0d", reported, count_ok, count_aborted,
             count_error);
    $display("kills: on push %0d, stale %0d, in the report cycle %0d, after finish %0d",
             count_kill_on_push, count_stale_kill, count_late_kill, count_kill_after_finish);
    if (reported < COMMANDS) begin
      fail($sformatf("only %0d of %0d commands reported", reported, COMMANDS));
    end
    if ((count_ok < 1000) || (count_aborted < 1000) || (count_error < 1000) ||
        (count_kill_on_push < 10) || (count_stale_kill < 100) || (count_late_kill < 10) ||
        (count_both_full < 1000)) begin
      fail("a case was not reached often enough");
    end
    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

endmodule
