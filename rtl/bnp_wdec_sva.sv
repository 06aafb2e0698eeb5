// Weight decoder checker, bound into every bnp_wdec
module bnp_wdec_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic wgt_req_valid,
    input logic wgt_req_ready,
    input dma_req_t wgt_req,
    input logic wgt_beat_valid,
    input logic [AXI_LEN_W:0] wgt_pending,
    input logic [$clog2(WBUF_BEATS+1)-1:0] wgt_used,
    input logic [1:0][$clog2(WBUF_BEATS+1)-1:0] wbuf_unread,
    input logic bias_req_valid,
    input logic bias_req_ready,
    input dma_req_t bias_req,
    input logic bias_beat_valid,
    input logic [AXI_LEN_W:0] bias_pending,
    input logic [$clog2(BBUF_BEATS+1)-1:0] bias_used,
    input logic [1:0][$clog2(BBUF_BEATS+1)-1:0] bbuf_unread,
    input logic [3:0] beat_valid,
    input logic [3:0][1:0] beat_slot,
    input logic read_pend,
    input logic [1:0] bias_count,
    input logic bias_pend,
    input logic extract,
    input logic pair,
    input logic beat_pop,
    input logic bias_release,

    // Group queues
    input logic [ENGINES-1:0] grp_valid,
    input logic [ENGINES-1:0] grp_ready,
    input wgroup_t [ENGINES-1:0] group,
    input logic [ENGINES-1:0] out_stopped,
    input logic [ENGINES-1:0][$clog2(GROUP_QUEUE_DEPTH+1)-1:0] queue_stored,
    input logic [ENGINES-1:0][1:0] queue_push,
    input wgroup_t [ENGINES-1:0][1:0] queue_group,
    input logic [ENGINES-1:0] queue_read,
    input logic [ENGINES-1:0] queue_read_pend,
    input logic [ENGINES-1:0][2:0] queue_out_valid
);

  localparam int PAGE_BEATS = 1 << (PAGE_4K_SHIFT - BEAT_SHIFT);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // DMA requests hold until taken, and beats only return for requests in flight
  a_wgt_req_hold :
  assert property (wgt_req_valid && !wgt_req_ready |=> wgt_req_valid && $stable(wgt_req));
  a_bias_req_hold :
  assert property (bias_req_valid && !bias_req_ready |=> bias_req_valid && $stable(bias_req));
  a_wgt_req_size :
  assert property (wgt_req_valid |-> 32'(wgt_req.beats_m1) < AXI_MAX_BEATS &&
      wgt_req.addr[BEAT_SHIFT-1:0] == '0);
  a_bias_req_size :
  assert property (bias_req_valid |-> 32'(bias_req.beats_m1) < AXI_MAX_BEATS &&
      bias_req.addr[BEAT_SHIFT-1:0] == '0);
  a_wgt_beat_owed :
  assert property (wgt_beat_valid |-> wgt_pending != '0);
  a_bias_beat_owed :
  assert property (bias_beat_valid |-> bias_pending != '0);
  a_wgt_pending_max :
  assert property (32'(wgt_pending) <= WGT_MAX_BURSTS);
  a_bias_pending_max :
  assert property (32'(bias_pending) <= BIAS_MAX_BURSTS);
  a_bias_req_max :
  assert property (bias_req_valid |-> 32'(bias_req.beats_m1) < BIAS_MAX_BEATS);

  // Every request stays inside one 4 KB page, so the DMA never cuts it and the counts
  // above are bursts on the bus
  a_wgt_req_page :
  assert property (wgt_req_valid |-> 32'(wgt_req.addr[PAGE_4K_SHIFT-1:BEAT_SHIFT]) +
      32'(wgt_req.beats_m1) < PAGE_BEATS);
  a_bias_req_page :
  assert property (bias_req_valid |-> 32'(bias_req.addr[PAGE_4K_SHIFT-1:BEAT_SHIFT]) +
      32'(bias_req.beats_m1) < PAGE_BEATS);

  // Buffer room covers every beat requested and not yet read, the beat in the port
  // register included
  a_wbuf_room :
  assert property (32'(wgt_used) <= WBUF_BEATS);
  a_wbuf_unread :
  assert property (32'(wbuf_unread[0]) + 32'(wbuf_unread[1]) <= 32'(wgt_used));
  a_wbuf_arriving :
  assert property (32'(wbuf_unread[0]) + 32'(wbuf_unread[1]) + 32'(wgt_beat_valid) <=
      32'(wgt_used));
  a_bbuf_room :
  assert property (32'(bias_used) <= BBUF_BEATS);
  a_bbuf_unread :
  assert property (32'(bbuf_unread[0]) + 32'(bbuf_unread[1]) <= 32'(bias_used));
  a_bbuf_arriving :
  assert property (32'(bbuf_unread[0]) + 32'(bbuf_unread[1]) + 32'(bias_beat_valid) <=
      32'(bias_used));
  a_beat_queue :
  assert property ($countones(beat_valid) + 32'(read_pend) <= 4);
  a_beat_queue_order :
  assert property ((!beat_valid[1] || beat_valid[0]) && (!beat_valid[2] || beat_valid[1]) &&
      (!beat_valid[3] || beat_valid[2]));

  // Queued beats sit in distinct store slots
  for (genvar i = 1; i < 4; i++) begin : g_slots
    for (genvar k = 0; k < i; k++) begin : g_pair
      a_beat_slots :
      assert property (beat_valid[i] |-> beat_slot[i] != beat_slot[k]);
    end
  end

  // The second group of a pair comes with the first, and a cycle pops at most one beat
  // and releases at most one bias beat
  a_pair :
  assert property (pair |-> extract);
  a_pop :
  assert property (beat_pop |-> extract && beat_valid[0]);
  a_bias_release :
  assert property (bias_release |-> extract);

  // Bias beats read ahead are beats of the buffer not yet released
  a_bias_ahead :
  assert property (32'(bias_count) + 32'(bias_pend) <= 2);
  a_bias_ahead_stored :
  assert property (32'(bias_count) + 32'(bias_pend) <= 32'(bbuf_unread[0]) + 32'(bbuf_unread[1]));

  // Per engine: a group stays until the MAC array takes it, unless its step was stopped.
  // The queue never overflows or underflows, every group goes to the engine of its
  // unit's parity, and two groups written in one cycle belong to one step.
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    a_grp_hold :
    assert property (grp_valid[e] && !grp_ready[e] && !out_stopped[e] |=> grp_valid[e] && $stable(
        group[e]
    ));
    a_grp_bias :
    assert property (grp_valid[e] && !group[e].eor |->
        group[e].bias_x == '0 && group[e].bias_h == '0);
    a_grp_tag :
    assert property (grp_valid[e] |-> group[e].row.tag == group[e].tag);
    a_grp_engine :
    assert property (grp_valid[e] |-> group[e].row.index[0] == 1'(e));

    a_queue_max :
    assert property (32'(queue_stored[e]) <= GROUP_QUEUE_DEPTH);
    a_queue_push_room :
    assert property (32'(queue_stored[e]) + 32'(queue_push[e][0]) + 32'(queue_push[e][1]) <=
        GROUP_QUEUE_DEPTH + 32'(queue_read[e]));
    a_queue_push_order :
    assert property (queue_push[e][1] |-> queue_push[e][0]);
    a_queue_read :
    assert property (queue_read[e] |-> queue_stored[e] != '0);
    a_queue_out :
    assert property ($countones(queue_out_valid[e]) + 32'(queue_read_pend[e]) <= 3);
    a_queue_out_order :
    assert property ((!queue_out_valid[e][1] || queue_out_valid[e][0]) &&
        (!queue_out_valid[e][2] || queue_out_valid[e][1]));
    for (genvar g = 0; g < 2; g++) begin : g_push
      a_queue_deal :
      assert property (queue_push[e][g] |-> queue_group[e][g].row.index[0] == 1'(e));
    end
    a_queue_pair_tag :
    assert property (queue_push[e][1] |-> queue_group[e][1].tag == queue_group[e][0].tag);
  end

  c_pair :
  cover property (pair);

endmodule

// The queue connections name both engines
bind bnp_wdec bnp_wdec_sva u_wdec_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wgt_req_valid(wgt_rd.req_valid),
    .wgt_req_ready(wgt_rd.req_ready),
    .wgt_req(wgt_rd.req),
    .wgt_beat_valid(wgt_beat_valid),
    .wgt_pending(9'(u_wgt_req.pend_count)),
    .wgt_used(u_wgt_req.used),
    .wbuf_unread(wbuf_unread),
    .bias_req_valid(bias_rd.req_valid),
    .bias_req_ready(bias_rd.req_ready),
    .bias_req(bias_rd.req),
    .bias_beat_valid(bias_beat_valid),
    .bias_pending(9'(u_bias_req.pend_count)),
    .bias_used(u_bias_req.used),
    .bbuf_unread(bbuf_unread),
    .beat_valid(beat_valid),
    .beat_slot(beat_slot),
    .read_pend(read_pend),
    .bias_count(bias_count),
    .bias_pend(bias_pend),
    .extract(u_unpack.extract),
    .pair(u_unpack.pair),
    .beat_pop(beat_pop),
    .bias_release(bias_release),
    .grp_valid({grp[1].valid, grp[0].valid}),
    .grp_ready({grp[1].ready, grp[0].ready}),
    .group({grp[1].group, grp[0].group}),
    .out_stopped({
      stop[g_queue[1].u_group_queue.out_index[0]], stop[g_queue[0].u_group_queue.out_index[0]]
    }),
    .queue_stored({g_queue[1].u_group_queue.stored_total, g_queue[0].u_group_queue.stored_total}),
    .queue_push(queue_push),
    .queue_group(queue_group),
    .queue_read({g_queue[1].u_group_queue.read_go, g_queue[0].u_group_queue.read_go}),
    .queue_read_pend({g_queue[1].u_group_queue.read_pend, g_queue[0].u_group_queue.read_pend}),
    .queue_out_valid({g_queue[1].u_group_queue.out_valid, g_queue[0].u_group_queue.out_valid})
);
