// Proof harness of one engine's group queue at a depth of eight: steps enter and leave
// as the decoder's step queue moves them, the unpacker writes the groups of one step at
// a time, older step first, and each group carries its step and its place in the step
module wdec_queue_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Steps
    input logic       new_valid,
    input logic [1:0] kill,
    input logic       push_end,
    input logic       pop_free,

    // Unpacker and MAC array
    input logic [1:0] push,
    input logic       grp_ready
);

  localparam int DEPTH = 8;
  localparam int SEQ_W = 5;
  localparam int GROUP_W = $bits(wgroup_t);
  localparam int PTR_W = $clog2(DEPTH);

  logic first_cycle = 1'b1;

  // Entries of the step queue, head the older
  logic [1:0] valid;
  logic [1:0] pushed;
  logic [1:0] stopped;
  logic [1:0] stop;
  logic [1:0] stop_seen;
  logic head;
  logic tail;
  logic current;
  logic can_push;
  logic pop;
  logic [1:0] holds;
  logic room;

  // Groups written and read per entry
  logic [1:0][SEQ_W-1:0] in_seq;
  logic [1:0][SEQ_W-1:0] out_seq;
  wgroup_t [1:0] push_group;

  bnp_wgrp_if grp ();

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  function automatic wgroup_t mark(input logic index, input logic [SEQ_W-1:0] seq);
    return wgroup_t'(GROUP_W'({index, seq}));
  endfunction

  // The unpacker works on the head until it has written all of it or the head stops
  assign tail = valid[head] ? !head : head;
  assign stop = valid & stopped;
  assign current = (valid[head] && !pushed[head] && !stop[head]) ? head : !head;
  assign can_push = valid[current] && !pushed[current] && !stop[current] && room;
  assign pop = valid[head] && (pushed[head] || stop[head]) && !holds[head] && pop_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      pushed <= '0;
      stopped <= '0;
      stop_seen <= '0;
      head <= 1'b0;
      in_seq <= '0;
      out_seq <= '0;
    end else begin
      stop_seen <= stop;
      for (int s = 0; s < 2; s++) begin
        if (valid[s] && kill[s]) begin
          stopped[s] <= 1'b1;
        end
      end
      if (push[0]) begin
        in_seq[current] <= in_seq[current] + SEQ_W'(push[0]) + SEQ_W'(push[1]);
      end
      if (can_push && push_end) begin
        pushed[current] <= 1'b1;
      end
      if (grp.valid && grp.ready) begin
        out_seq[grp.group[SEQ_W]] <= out_seq[grp.group[SEQ_W]] + 1'b1;
      end
      if (pop) begin
        valid[head] <= 1'b0;
        head <= !head;
      end
      if (new_valid && !(valid[tail] && !(pop && (tail == head)))) begin
        valid[tail] <= 1'b1;
        pushed[tail] <= 1'b0;
        stopped[tail] <= 1'b0;
        stop_seen[tail] <= 1'b0;
        in_seq[tail] <= '0;
        out_seq[tail] <= '0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!push[1] || push[0]);
      assume (!push[0] || can_push);
      // A new step never lands in the slot that leaves in the same cycle
      assume (!(new_valid && pop && (tail == head)));
    end
  end

  assign push_group[0] = mark(current, in_seq[current]);
  assign push_group[1] = mark(current, in_seq[current] + 1'b1);
  assign grp.ready = grp_ready;

  bnp_wdec_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .head(head),
      .stop(stop),
      .push(push),
      .push_index(current),
      .push_group(push_group),
      .room(room),
      .holds(holds),
      .grp(grp)
  );

  // Every group taken is the next of a live step, or of one stopped in this cycle, and
  // the queue holds a group of every live step with groups still to go out
  logic out_index;
  logic [1:0] holds_ok;

  assign out_index = grp.group[SEQ_W];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      holds_ok[s] = !valid[s] || stop[s] || (holds[s] == (out_seq[s] != in_seq[s]));
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (grp.valid) begin
        queue_group :
        assert (grp.group == mark(out_index, out_seq[out_index]) && valid[out_index]
            && !stop_seen[out_index] && (out_seq[out_index] != in_seq[out_index]));
      end
      queue_holds : assert (&holds_ok);
      queue_fill : assert (32'(u_queue.stored_total) <= DEPTH);
    end
  end

  // The banks never read an address written in the same cycle, whose data the RAM
  // wrapper leaves undefined
  for (genvar b = 0; b < 2; b++) begin : g_bank_rw
    always @(*) begin
      if (rst_n && u_queue.bank_we[b] && u_queue.bank_re[b]) begin
        queue_bank_rw : assert (u_queue.bank_waddr[b] != u_queue.rd_ptr[PTR_W-1:1]);
      end
    end
  end

  // Inductive invariants: the groups inside, oldest first (output queue, the read in
  // flight, then the banks from the read pointer), are the older step's next groups and
  // then the newer step's, each step's in its own order up to its last one written
  localparam int ITEMS = 3 + 1 + DEPTH;

  wgroup_t [DEPTH-1:0] ram_word;
  logic [ITEMS-1:0] item_valid;
  logic [ITEMS-1:0] item_index;
  wgroup_t [ITEMS-1:0] item_group;
  logic walk_ok;

  for (genvar a = 0; a < DEPTH / 2; a++) begin : g_word
    assign ram_word[2*a] = u_queue.g_bank[0].u_ram.g_flops.mem[a];
    assign ram_word[2*a+1] = u_queue.g_bank[1].u_ram.g_flops.mem[a];
  end

  always_comb begin
    logic [1:0][SEQ_W-1:0] next;
    logic newer_seen;
    for (int j = 0; j < 3; j++) begin
      item_valid[j] = u_queue.out_valid[j];
      item_index[j] = u_queue.out_index[j];
      item_group[j] = u_queue.out_group[j];
    end
    item_valid[3] = u_queue.read_pend;
    item_index[3] = u_queue.read_pend_index;
    item_group[3] = u_queue.bank_rdata[u_queue.read_pend_bank];
    for (int i = 0; i < DEPTH; i++) begin
      item_valid[4+i] = i < 32'(u_queue.stored_total);
      item_index[4+i] = (i < 32'(u_queue.stored[head])) ? head : !head;
      item_group[4+i] = ram_word[PTR_W'(u_queue.rd_ptr + PTR_W'(i))];
    end

    walk_ok = (32'(u_queue.stored[0]) + 32'(u_queue.stored[1]) <= DEPTH)
        && (u_queue.wr_ptr == u_queue.rd_ptr + PTR_W'(u_queue.stored_total))
        && (!u_queue.read_pend || (u_queue.read_pend_bank == !u_queue.rd_ptr[0]))
        && (!u_queue.out_valid[1] || u_queue.out_valid[0])
        && (!u_queue.out_valid[2] || u_queue.out_valid[1])
        && (32'(u_queue.out_count) + 32'(u_queue.read_pend) <= 3);
    next = out_seq;
    newer_seen = 1'b0;
    for (int k = 0; k < ITEMS; k++) begin
      if (item_valid[k]) begin
        walk_ok = walk_ok && valid[item_index[k]] && !stop_seen[item_index[k]]
            && (item_group[k] == mark(item_index[k], next[item_index[k]]))
            && (next[item_index[k]] != in_seq[item_index[k]]);
        if (item_index[k] != head) begin
          newer_seen = 1'b1;
        end else begin
          walk_ok = walk_ok && !newer_seen;
        end
        next[item_index[k]] = next[item_index[k]] + 1'b1;
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (valid[e] && !stop_seen[e]) begin
        walk_ok = walk_ok && (next[e] == in_seq[e]);
      end
      if (!valid[e] || stop_seen[e]) begin
        walk_ok = walk_ok && (u_queue.stored[e] == '0);
      end
    end
    // The newer step's groups wait only behind an older step written whole
    if (valid[!head] && (in_seq[!head] != out_seq[!head])) begin
      walk_ok = walk_ok && (pushed[head] || stop[head] || !valid[head]);
    end
    walk_ok = walk_ok && (valid[head] || !valid[!head]);
  end

  always @(*) begin
    if (rst_n) begin
      queue_walk : assert (walk_ok);
    end
  end

  always @(*) begin
    if (rst_n) begin
      queue_reach_full : cover (!room && grp.valid && valid[0] && valid[1]);
      queue_reach_drop_newer :
      cover (stop[!head] && (u_queue.stored[!head] != '0) && (u_queue.stored[head] != '0));
      queue_reach_drop_older : cover (stop[head] && (u_queue.stored[head] != '0) && valid[!head]);
      queue_reach_pair : cover (push == 2'b11 && u_queue.bypass == 1'b0);
    end
  end

endmodule
