// Operand buffer checker, bound into every bnp_opbuf
module bnp_opbuf_sva
  import bnp_pkg::*;
#(
    parameter int REQS = 8,
    parameter int PREFETCH_REQS = 1,
    parameter int REQ_CNT_W = 4,
    parameter int REQ_BEATS_W = 6,
    parameter int RELEASE_DELAY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_xh_held,
    input logic [1:0] slot_xh_half,
    input logic [1:0] slot_m_held,
    input logic [1:0] slot_m_half,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0] slot_drop,
    input logic [1:0][ENGINES-1:0] slot_m_done,
    input logic [1:0][ENGINES-1:0] slot_gate_seen,
    input logic [1:0][ENGINES-1:0] slot_proj_seen,
    input logic head,
    input logic [1:0] half_busy,
    input logic [1:0] half_open,
    input logic claim_now,
    input logic claim_half,
    input logic start_now,
    input logic start_half,
    input logic [REQ_CNT_W-1:0] req_count,
    input logic [1:0][REQ_CNT_W-1:0] slot_prefetch_reqs,
    input logic loader_issue,
    input logic loader_slot,
    input logic [REQ_BEATS_W-1:0] beat_index,
    input logic [REQ_BEATS_W-1:0] head_beats_m1,
    input logic beat_valid,
    input logic beat_last,
    input logic req_valid,
    input logic req_ready,
    input logic [AXI_LEN_W-1:0] req_beats_m1,
    input logic land_write,
    input logic land_half,
    input logic kill_valid,
    input logic [TAG_W-1:0] kill_tag,
    input logic [RELEASE_DELAY-1:0] gate_release,
    input logic [RELEASE_DELAY-1:0] proj_release,
    input logic [ENGINES-1:0] mt_write,
    input logic [ENGINES-1:0] mt_half,
    input logic [ENGINES-1:0][COL_W-1:0] mt_col,
    input logic [ENGINES-1:0] rd_valid,
    input logic [ENGINES-1:0] rd_half,
    input logic [ENGINES-1:0] gate_ready,
    input logic [ENGINES-1:0] proj_ready,
    input logic [ENGINES-1:0] gate_end_hit,
    input logic [ENGINES-1:0] proj_end_hit,
    input logic [ENGINES-1:0] mwr_valid,
    input logic [ENGINES-1:0][TAG_W-1:0] mwr_tag
);

  logic gate_half;
  logic proj_half;
  logic [TAG_W-1:0] head_tag;
  logic head_kill;
  logic [TAG_W-1:0] head_tag_q;
  logic gate_half_q;
  logic proj_half_q;

  assign gate_half = slot_xh_half[head];
  assign proj_half = slot_m_half[head];
  assign head_tag  = slot_tag[head];
  assign head_kill = kill_valid && (kill_tag == head_tag);

  always_ff @(posedge clk) begin
    head_tag_q  <= head_tag;
    gate_half_q <= gate_half;
    proj_half_q <= proj_half;
  end

  // Request bookkeeping
  a_req_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_count <= REQ_CNT_W'(REQS));

  // A load behind a live running step stays within that step's prefetch limit
  a_prefetch_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   loader_issue && (loader_slot != head) && !slot_drop[head] |->
                   req_count < slot_prefetch_reqs[head]);

  for (genvar s = 0; s < 2; s++) begin : g_prefetch
    a_prefetch_reqs_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid[s] |-> (slot_prefetch_reqs[s] >= REQ_CNT_W'(PREFETCH_REQS)) &&
                                       (slot_prefetch_reqs[s] <= REQ_CNT_W'(REQS)));
  end

  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> req_beats_m1 < 8'(1 << REQ_BEATS_W));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> req_count != '0);

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid |-> (beat_last == (beat_index == head_beats_m1)));

  // Half allocation
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_now |-> !half_busy[claim_half]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> half_open[start_half]);

  a_xh_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (slot_valid == 2'b11) && (slot_xh_held == 2'b11) |->
                   slot_xh_half[0] != slot_xh_half[1]);

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_own_halves_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid[s] && slot_xh_held[s] && slot_m_held[s] |->
                     slot_xh_half[s] != slot_m_half[s]);

    a_no_load_into_claimed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     land_write && slot_valid[s] && slot_m_held[s] |-> land_half != slot_m_half[s]);
  end

  // A half is released only once every engine has ended its phase
  a_gate_release_all :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gate_release[RELEASE_DELAY-1] |-> slot_gate_seen[head] == '1);

  a_proj_release_all :
  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_release[RELEASE_DELAY-1] |-> slot_proj_seen[head] == '1);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    for (genvar s = 0; s < 2; s++) begin : g_slot
      a_no_mt_into_loaded :
      assert property (@(posedge clk) disable iff (!rst_n)
                       mt_write[e] && slot_valid[s] && slot_xh_held[s] |->
                       mt_half[e] != slot_xh_half[s]);
    end

    // m_t columns of engine e have column parity e
    a_mt_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mt_write[e] |-> mt_col[e][ENGINE_W-1:0] == ENGINE_W'(e));

    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
                     land_write && mt_write[e] |-> land_half != mt_half[e]);

    a_no_read_while_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_valid[e] && land_write |-> rd_half[e] != land_half);

    for (genvar w = 0; w < ENGINES; w++) begin : g_writer
      a_no_read_while_mt :
      assert property (@(posedge clk) disable iff (!rst_n)
                       rd_valid[e] && mt_write[w] |-> rd_half[e] != mt_half[w]);

      if (w > e) begin : g_pair
        a_mt_banks_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
                         mt_write[e] && mt_write[w] |->
                         mt_col[e][LANE_W-1:0] != mt_col[w][LANE_W-1:0]);
      end
    end

    a_read_ready_half :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_valid[e] |-> (gate_ready[e] && (rd_half[e] == gate_half)) ||
                                     (proj_ready[e] && (rd_half[e] == proj_half)) ||
                                     $past(
        gate_ready[e] && (rd_half[e] == gate_half)
    ) || $past(
        proj_ready[e] && (rd_half[e] == proj_half)
    ));

    a_mt_has_half :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mwr_valid[e] && slot_valid[head] && !slot_drop[head] &&
                     (mwr_tag[e] == head_tag) |-> slot_m_held[head]);

    // The array registers its ready, so a ready is held, with its tag and half, until
    // the engine's end pulse or a kill, and a killed step keeps its half a cycle longer
    a_gate_ready_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     gate_ready[e] && !gate_end_hit[e] && !head_kill |=>
                     gate_ready[e] && (head_tag == head_tag_q) && (gate_half == gate_half_q));

    a_proj_ready_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     proj_ready[e] && !proj_end_hit[e] && !head_kill |=>
                     proj_ready[e] && (head_tag == head_tag_q) && (proj_half == proj_half_q));

    a_gate_kill_keeps_half :
    assert property (@(posedge clk) disable iff (!rst_n)
                     gate_ready[e] && head_kill |=> half_busy[gate_half_q]);

    a_proj_kill_keeps_half :
    assert property (@(posedge clk) disable iff (!rst_n)
                     proj_ready[e] && head_kill |=> half_busy[proj_half_q]);

    a_proj_after_all_mt :
    assert property (@(posedge clk) disable iff (!rst_n) proj_ready[e] |-> slot_m_done[head] == '1);
  end

endmodule

bind bnp_opbuf bnp_opbuf_sva #(
    .REQS(REQS),
    .PREFETCH_REQS(PREFETCH_REQS),
    .REQ_CNT_W(REQ_CNT_W),
    .REQ_BEATS_W(REQ_BEATS_W),
    .RELEASE_DELAY(RELEASE_DELAY)
) u_opbuf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid),
    .slot_xh_held(slot_xh_held),
    .slot_xh_half(slot_xh_half),
    .slot_m_held(slot_m_held),
    .slot_m_half(slot_m_half),
    .slot_tag(slot_tag),
    .slot_drop(slot_drop),
    .slot_m_done(slot_m_done),
    .slot_gate_seen(slot_gate_seen),
    .slot_proj_seen(slot_proj_seen),
    .head(head),
    .half_busy(half_busy),
    .half_open(half_open),
    .claim_now(claim_now),
    .claim_half(claim_half),
    .start_now(start_now),
    .start_half(start_half),
    .req_count(req_count),
    .slot_prefetch_reqs(slot_prefetch_reqs),
    .loader_issue(loader_issue),
    .loader_slot(loader_slot),
    .beat_index(beat_index),
    .head_beats_m1(req_head.beats_m1),
    .beat_valid(op_rd.beat_valid),
    .beat_last(op_rd.beat_last),
    .req_valid(op_rd.req_valid),
    .req_ready(op_rd.req_ready),
    .req_beats_m1(op_rd.req.beats_m1),
    .land_write(land_write),
    .land_half(land_half),
    .kill_valid(step.kill_valid),
    .kill_tag(step.kill_tag),
    .gate_release(gate_release),
    .proj_release(proj_release),
    .mt_write(mt_write),
    .mt_half(mt_half),
    .mt_col(mt_col),
    .rd_valid(rd_valid),
    .rd_half(rd_half),
    .gate_ready(gate_ready),
    .proj_ready(proj_ready),
    .gate_end_hit(gate_end_hit),
    .proj_end_hit(proj_end_hit),
    .mwr_valid(mwr_valid),
    .mwr_tag(mwr_tag)
);
