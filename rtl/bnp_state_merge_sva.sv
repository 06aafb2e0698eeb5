// Column merge checker, bound into every bnp_state_merge
module bnp_state_merge_sva
  import bnp_pkg::*;
#(
    parameter int DESTS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [ENGINES-1:0]                            in_valid,
    input logic [ENGINES-1:0]                            in_ready,
    input logic [ENGINES-1:0][   TAG_W-1:0]              in_tag,
    input logic [ENGINES-1:0][   ROW_W-1:0]              in_col,
    input logic [ENGINES-1:0][   DESTS-1:0]              in_dest,
    input logic [ENGINES-1:0]                            in_last,
    input logic [ENGINES-1:0][ STREAMS-1:0][ W8_W-1:0]   in_h,
    input logic [ENGINES-1:0][ STREAMS-1:0][CELL_W-1:0]  in_c,

    input logic                  head,
    input logic [1:0]            slot_valid,
    input logic [1:0]            slot_new,
    input logic [1:0]            slot_drop,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0][DIM_W-1:0] slot_gate_units,
    input logic [1:0][DIM_W-1:0] slot_proj_units,

    input logic                                stage_free,
    input logic                                merge_valid,
    input logic [ENGINE_W-1:0]                 merge_engine,
    input logic                                merge_owner,
    input logic [   ROW_W-1:0]                 merge_col,
    input logic [   DESTS-1:0]                 merge_dest,
    input logic                                merge_last,
    input logic                                merge_own_last,
    input logic [ STREAMS-1:0][  W8_W-1:0]     merge_h,
    input logic [ STREAMS-1:0][CELL_W-1:0]     merge_c,
    input logic [           1:0]               slot_held
);

  localparam int POS_W = DIM_W + 1;

  typedef struct packed {
    logic [ROW_W-1:0] col;
    logic [DESTS-1:0] dest;
    logic last;
    logic [STREAMS-1:0][W8_W-1:0] h;
    logic [STREAMS-1:0][CELL_W-1:0] c;
  } column_t;

  // Units u < n of a phase that engine e runs
  function automatic logic [POS_W-1:0] own_count(input logic [POS_W-1:0] n, input int e);
    return (n + POS_W'(ENGINES - 1 - e)) >> ENGINE_W;
  endfunction

  // Units of engine e that come before position pos of the step, both phases in turn
  function automatic logic [POS_W-1:0] own_below(input logic [POS_W-1:0] pos,
                                                 input logic [DIM_W-1:0] gate, input int e);
    if (pos <= POS_W'(gate)) return own_count(pos, e);
    return own_count(POS_W'(gate), e) + own_count(pos - POS_W'(gate), e);
  endfunction

  // Unit index of engine e's k-th own unit of a step
  function automatic logic [POS_W-1:0] own_index(input logic [POS_W-1:0] k,
                                                 input logic [DIM_W-1:0] gate, input int e);
    logic [POS_W-1:0] gate_own;
    gate_own = own_count(POS_W'(gate), e);
    if (k < gate_own) return (k << ENGINE_W) + POS_W'(e);
    return ((k - gate_own) << ENGINE_W) + POS_W'(e);
  endfunction

  // Columns merged per queue slot, and live columns taken from each engine
  logic [1:0][POS_W-1:0] merged;
  logic [ENGINES-1:0][1:0][POS_W-1:0] sent;
  column_t [ENGINES-1:0] taken;
  logic [1:0] drop_q;

  logic [1:0][POS_W-1:0] total;
  logic [ENGINES-1:0][1:0][POS_W-1:0] own_total;
  logic [ENGINES-1:0][1:0][POS_W-1:0] own_merged;
  logic [ENGINES-1:0][1:0] pending;
  logic [1:0] live;
  logic [1:0] kept;
  logic [ENGINES-1:0][1:0] live_hit;
  logic [ENGINES-1:0] in_take;
  logic [ENGINES-1:0] live_take;
  column_t [ENGINES-1:0] bus;
  column_t merged_column;

  logic merge_take;
  logic [POS_W-1:0] take_pos;
  logic [POS_W-1:0] take_unit;
  logic [ENGINE_W-1:0] take_engine;

  assign merge_take = merge_valid && stage_free;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      total[s] = POS_W'(slot_gate_units[s]) + POS_W'(slot_proj_units[s]);
      live[s]  = slot_valid[s] && !slot_drop[s];
      kept[s]  = slot_valid[s] && !(slot_drop[s] && drop_q[s]);
    end
    for (int e = 0; e < ENGINES; e++) begin
      in_take[e] = in_valid[e] && in_ready[e];
      bus[e] = '{col: in_col[e], dest: in_dest[e], last: in_last[e], h: in_h[e], c: in_c[e]};
      for (int s = 0; s < 2; s++) begin
        own_total[e][s] = own_count(POS_W'(slot_gate_units[s]), e) +
            own_count(POS_W'(slot_proj_units[s]), e);
        own_merged[e][s] = own_below(merged[s], slot_gate_units[s], e);
        pending[e][s] = sent[e][s] != own_merged[e][s];
        live_hit[e][s] = live[s] && (slot_tag[s] == in_tag[e]);
      end
      live_take[e] = in_take[e] && (live_hit[e] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged <= '0;
      sent   <= '0;
      drop_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        drop_q[s] <= slot_valid[s] && slot_drop[s] && !slot_new[s];
        if (merge_take && (merge_owner == 1'(s))) begin
          merged[s] <= merged[s] + 1'b1;
        end
        for (int e = 0; e < ENGINES; e++) begin
          if (in_take[e] && live_hit[e][s]) begin
            sent[e][s] <= sent[e][s] + 1'b1;
          end
        end
        if (slot_new[s]) begin
          merged[s] <= '0;
          for (int e = 0; e < ENGINES; e++) begin
            sent[e][s] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (live_take[e]) begin
        taken[e] <= bus[e];
      end
    end
  end

  // Cell updates: an engine hands over no more columns of a step than it has units, and
  // marks its last
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    for (genvar s = 0; s < 2; s++) begin : g_slot
      a_engine_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                       in_take[e] && live_hit[e][s] |->
                       sent[e][s] < own_total[e][s] &&
                       in_last[e] == (sent[e][s] + 1'b1 == own_total[e][s]));

      // The k-th column of a step from engine e is of its k-th own unit, counted on from
      // the gate phase into the projection phase
      a_engine_unit :
      assert property (@(posedge clk) disable iff (!rst_n)
                       in_take[e] && live_hit[e][s] |->
                       POS_W'(in_col[e]) == own_index(sent[e][s], slot_gate_units[s], e));

      // Nothing lost or doubled
      a_merge_counts :
      assert property (@(posedge clk) disable iff (!rst_n)
                       live[s] |->
                       sent[e][s] >= own_merged[e][s] &&
                       sent[e][s] <= own_merged[e][s] + 1'b1 &&
                       sent[e][s] <= own_total[e][s] && merged[s] <= total[s]);

      a_merge_waits :
      assert property (@(posedge clk) disable iff (!rst_n)
                       kept[s] && pending[e][s] |-> !in_ready[e] && slot_held[s]);
    end

    a_merge_no_stale :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !in_ready[e] |-> (kept & {pending[e][1], pending[e][0]}) != '0);
  end

  // Merged column: the next unit of the oldest step with units left
  assign take_pos = merged[merge_owner];
  assign take_unit = (take_pos < POS_W'(slot_gate_units[merge_owner])) ?
      take_pos : take_pos - POS_W'(slot_gate_units[merge_owner]);
  assign take_engine = ENGINE_W'(take_unit);
  assign merged_column = '{
      col: merge_col,
      dest: merge_dest,
      last: merge_own_last,
      h: merge_h,
      c: merge_c
  };

  a_merge_live :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> live[merge_owner] && take_pos < total[merge_owner]);

  a_merge_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |->
                   merge_owner == head || !live[head] || merged[head] == total[head]);

  a_merge_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_engine == take_engine);

  a_merge_step_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_last == (take_pos + 1'b1 == total[merge_owner]));

  a_merge_engine_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_own_last ==
                   (own_merged[take_engine][merge_owner] + 1'b1 ==
                    own_total[take_engine][merge_owner]));

  a_merge_col :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> POS_W'(merge_col) == take_unit);

  a_merge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take && pending[take_engine][merge_owner] |->
                   merged_column == taken[take_engine]);

  a_merge_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take && !pending[take_engine][merge_owner] |->
                   live_take[take_engine] && live_hit[take_engine][merge_owner] &&
                   merged_column == bus[take_engine]);

  // Reachability
  for (genvar e = 0; e < ENGINES; e++) begin : g_reach
    c_merge_stall :
    cover property (@(posedge clk) disable iff (!rst_n)
                    in_valid[e] && !in_ready[e] && merge_valid && merge_engine != ENGINE_W'(e));
  end

  // A step of one unit, and phases of an odd unit count ended by engine 0
  c_merge_single :
  cover property (@(posedge clk) disable iff (!rst_n)
                  merge_take && merge_last && total[merge_owner] == POS_W'(1));

  c_merge_odd_gate :
  cover property (@(posedge clk) disable iff (!rst_n)
                  merge_take && take_pos + 1'b1 == POS_W'(slot_gate_units[merge_owner]) &&
                  slot_gate_units[merge_owner][0] && slot_gate_units[merge_owner] > 1);

  c_merge_odd_proj :
  cover property (@(posedge clk) disable iff (!rst_n)
                  merge_take && merge_last && slot_proj_units[merge_owner][0] &&
                  slot_proj_units[merge_owner] > 1);

  c_merge_gate_end :
  cover property (@(posedge clk) disable iff (!rst_n)
                  merge_take && !merge_last &&
                  take_pos + 1'b1 == POS_W'(slot_gate_units[merge_owner]));

endmodule

bind bnp_state_merge bnp_state_merge_sva #(
    .DESTS(DESTS)
) u_merge_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_tag(in_tag),
    .in_col(in_col),
    .in_dest(in_dest),
    .in_last(in_last),
    .in_h(in_h),
    .in_c(in_c),
    .head(head),
    .slot_valid(slot_valid),
    .slot_new(slot_new),
    .slot_drop(slot_drop),
    .slot_tag(slot_tag),
    .slot_gate_units(slot_gate_units),
    .slot_proj_units(slot_proj_units),
    .stage_free(stage_free),
    .merge_valid(merge_valid),
    .merge_engine(merge_engine),
    .merge_owner(merge_owner),
    .merge_col(merge_col),
    .merge_dest(merge_dest),
    .merge_last(merge_last),
    .merge_own_last(merge_own_last),
    .merge_h(merge_h),
    .merge_c(merge_c),
    .slot_held(slot_held)
);
