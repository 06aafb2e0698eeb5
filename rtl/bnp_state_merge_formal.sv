// Column merge properties in forms that Yosys reads, for SymbiYosys
module bnp_state_merge_formal
  import bnp_pkg::*;
#(
    parameter int DESTS = 3
) (
    input logic clk,
    input logic rst_n,

    // Engine columns
    input logic [ENGINES-1:0]                            in_valid,
    input logic [ENGINES-1:0]                            in_ready,
    input logic [ENGINES-1:0][   TAG_W-1:0]              in_tag,
    input logic [ENGINES-1:0][   ROW_W-1:0]              in_col,
    input logic [ENGINES-1:0][   DESTS-1:0]              in_dest,
    input logic [ENGINES-1:0]                            in_last,
    input logic [ENGINES-1:0][ STREAMS-1:0][ W8_W-1:0]   in_h,
    input logic [ENGINES-1:0][ STREAMS-1:0][CELL_W-1:0]  in_c,

    // Step queue
    input logic                  head,
    input logic [1:0]            slot_valid,
    input logic [1:0]            slot_new,
    input logic [1:0]            slot_drop,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0][DIM_W-1:0] slot_gate_units,
    input logic [1:0][DIM_W-1:0] slot_proj_units,

    // Merged column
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
    input logic [           1:0]               slot_held,

    // Merge state for the inductive invariants
    input logic [ENGINES-1:0]                           hold_valid,
    input logic [ENGINES-1:0]                           hold_hit,
    input logic [ENGINES-1:0]                           hold_owner,
    input logic [ENGINES-1:0][  ROW_W-1:0]              hold_col,
    input logic [ENGINES-1:0][  DESTS-1:0]              hold_dest,
    input logic [ENGINES-1:0]                           hold_last,
    input logic [ENGINES-1:0][STREAMS-1:0][ W8_W-1:0]   hold_h,
    input logic [ENGINES-1:0][STREAMS-1:0][CELL_W-1:0]  hold_c,
    input logic [        1:0][  DIM_W-1:0]              slot_unit,
    input logic [        1:0]                           slot_phase,
    input logic [        1:0]                           slot_merged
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

  // Bookkeeping per queue slot: columns merged and live columns taken from each engine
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
  column_t [ENGINES-1:0] hold;
  column_t merged_column;

  logic merge_take;
  logic [POS_W-1:0] take_pos;
  logic [POS_W-1:0] take_unit;
  logic [ENGINE_W-1:0] take_engine;

  assign merge_take = merge_valid && stage_free;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      total[s] = POS_W'(slot_gate_units[s]) + POS_W'(slot_proj_units[s]);
      live[s] = slot_valid[s] && !slot_drop[s];

      // A column of a step dropped in this cycle may still sit in its hold
      kept[s] = slot_valid[s] && !(slot_drop[s] && drop_q[s]);
    end
    for (int e = 0; e < ENGINES; e++) begin
      in_take[e] = in_valid[e] && in_ready[e];
      bus[e] = '{
          col: in_col[e],
          dest: in_dest[e],
          last: in_last[e],
          h: in_h[e],
          c: in_c[e]
      };
      hold[e] = '{
          col: hold_col[e],
          dest: hold_dest[e],
          last: hold_last[e],
          h: hold_h[e],
          c: hold_c[e]
      };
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

  // Engines keep their side: the k-th live column of a step from engine e is its k-th
  // own unit, so an engine hands over no more columns than it has and marks its last
  logic [ENGINES-1:0][1:0] in_order;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < 2; s++) begin
        in_order[e][s] = !(in_take[e] && live_hit[e][s]) || ((sent[e][s] < own_total[e][s])
            && (in_last[e] == (sent[e][s] + 1'b1 == own_total[e][s])));
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (&in_order);
    end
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

  always @(*) begin
    if (rst_n && merge_take) begin
      merge_live : assert (live[merge_owner] && (take_pos < total[merge_owner]));
      merge_step_order :
      assert ((merge_owner == head) || !live[head] || (merged[head] == total[head]));
      merge_unit : assert (merge_engine == take_engine);
      merge_step_last : assert (merge_last == (take_pos + 1'b1 == total[merge_owner]));
      merge_engine_last :
      assert (merge_own_last ==
          (own_merged[take_engine][merge_owner] + 1'b1 == own_total[take_engine][merge_owner]));

      // The column as the engine handed it over, from the hold or straight off the bus
      if (pending[take_engine][merge_owner]) begin
        merge_held : assert (merged_column == taken[take_engine]);
      end else begin
        merge_bus :
        assert (live_take[take_engine] && live_hit[take_engine][merge_owner]
            && (merged_column == bus[take_engine]));
      end
    end
  end

  // Nothing lost or doubled: every live column taken is merged or waits, one per engine,
  // and holds back its engine. A dropped step's column leaves the hold a cycle after the
  // drop, and columns of dropped or unknown steps are never kept.
  logic [ENGINES-1:0][1:0] counts_ok;
  logic [ENGINES-1:0][1:0] waits_ok;
  logic [ENGINES-1:0] stale_ok;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < 2; s++) begin
        counts_ok[e][s] = !live[s] || ((sent[e][s] >= own_merged[e][s])
            && (sent[e][s] <= own_merged[e][s] + 1'b1) && (sent[e][s] <= own_total[e][s])
            && (merged[s] <= total[s]));
        waits_ok[e][s] = !(kept[s] && pending[e][s]) || (!in_ready[e] && slot_held[s]);
      end
      stale_ok[e] = in_ready[e] || ((kept & {pending[e][1], pending[e][0]}) != '0);
    end
  end

  always @(*) begin
    if (rst_n) begin
      merge_counts : assert (&counts_ok);
      merge_waits : assert (&waits_ok);
      merge_no_stale : assert (&stale_ok);
    end
  end

  // Inductive invariants: the order counters and the holds agree with the bookkeeping
  logic [1:0] slot_ok;
  logic [1:0][DIM_W-1:0] phase_units;
  logic [ENGINES-1:0] hold_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      phase_units[s] = slot_phase[s] ? slot_proj_units[s] : slot_gate_units[s];
      slot_ok[s] = !live[s] || ((merged[s] == (slot_phase[s] ?
          POS_W'(slot_gate_units[s]) + POS_W'(slot_unit[s]) : POS_W'(slot_unit[s]))
          + POS_W'(slot_merged[s]))
          && (slot_merged[s] == (merged[s] == total[s]))
          && (slot_unit[s] < phase_units[s])
          && (!slot_merged[s] || (slot_unit[s] + 1'b1 == phase_units[s]))
          && (!slot_phase[s] || (slot_proj_units[s] != '0)));
    end
    for (int e = 0; e < ENGINES; e++) begin
      hold_ok[e] = !hold_valid[e] || (hold_hit[e] && kept[hold_owner[e]]
          && pending[e][hold_owner[e]] && (hold[e] == taken[e])
          && (taken[e].last == (sent[e][hold_owner[e]] == own_total[e][hold_owner[e]])));
      for (int s = 0; s < 2; s++) begin
        if (kept[s] && pending[e][s]) begin
          hold_ok[e] = hold_ok[e] && hold_valid[e] && (hold_owner[e] == 1'(s));
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      merge_slots : assert (&slot_ok);
      merge_holds : assert (&hold_ok);
    end
  end

  // Reachability
  logic [ENGINES-1:0] stall_other;
  logic [ENGINES-1:0] stall_missing;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      stall_other[e] = in_valid[e] && !in_ready[e] && merge_valid
          && (merge_engine != ENGINE_W'(e));
      stall_missing[e] = in_valid[e] && !in_ready[e] && !merge_valid && live[merge_owner]
          && (take_engine != ENGINE_W'(e));
    end
  end

  always @(*) begin
    if (rst_n) begin
      merge_reach_gate_end :
      cover (merge_take && !merge_last
          && (take_pos + 1'b1 == POS_W'(slot_gate_units[merge_owner])));
      merge_reach_step_end :
      cover (merge_take && merge_last && (slot_gate_units[merge_owner] > 2)
          && (slot_proj_units[merge_owner] > 1));
      merge_reach_stall_0 : cover (stall_other[0]);
      merge_reach_stall_1 : cover (stall_other[1]);
      merge_reach_wait_0 : cover (stall_missing[0]);
      merge_reach_wait_1 : cover (stall_missing[1]);
      merge_reach_discard : cover (in_take[0] && (live_hit[0] == '0) && (slot_drop != '0));
      merge_reach_younger : cover (merge_take && (merge_owner != head) && slot_valid[head]);
      merge_reach_single : cover (merge_take && merge_last && (total[merge_owner] == POS_W'(1)));
      merge_reach_odd_gate :
      cover (merge_take && (take_pos + 1'b1 == POS_W'(slot_gate_units[merge_owner]))
          && slot_gate_units[merge_owner][0] && (slot_gate_units[merge_owner] > 1));
      merge_reach_odd_proj :
      cover (merge_take && merge_last && slot_proj_units[merge_owner][0]
          && (slot_proj_units[merge_owner] > 1));
    end
  end

endmodule

bind bnp_state_merge bnp_state_merge_formal #(
    .DESTS(DESTS)
) u_merge_formal (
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
    .slot_held(slot_held),
    .hold_valid(hold_valid),
    .hold_hit(hold_hit),
    .hold_owner(hold_owner),
    .hold_col(hold_col),
    .hold_dest(hold_dest),
    .hold_last(hold_last),
    .hold_h(hold_h),
    .hold_c(hold_c),
    .slot_unit(slot_unit),
    .slot_phase(slot_phase),
    .slot_merged(slot_merged)
);
