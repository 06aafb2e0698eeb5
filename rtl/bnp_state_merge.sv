// Column merge of the state writer. Each engine's columns pass a one-column hold
// register, so every col[e].ready is a flop, and the merge takes them in the order the
// units were dealt: unit u of a phase from engine u mod ENGINES, the count restarting
// with the projection phase. The column stage behind it therefore sees the column order
// of a single engine. Columns of dropped or unknown steps are taken and discarded.
module bnp_state_merge
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2,
    parameter int DESTS = 3
) (
    input logic clk,
    input logic rst_n,
    bnp_col_if.sink col[ENGINES],

    input logic head,
    input logic [QUEUE-1:0] slot_valid,
    input logic [QUEUE-1:0] slot_new,
    input logic [QUEUE-1:0] slot_drop,
    input logic [QUEUE-1:0][TAG_W-1:0] slot_tag,
    input logic [QUEUE-1:0][DIM_W-1:0] slot_gate_units,
    input logic [QUEUE-1:0][DIM_W-1:0] slot_proj_units,

    // Merged column towards the column stage
    input logic stage_free,
    output logic merge_valid,
    output logic [ENGINE_W-1:0] merge_engine,
    output logic merge_owner,
    output logic [ROW_W-1:0] merge_col,
    output logic [DESTS-1:0] merge_dest,
    output logic merge_last,
    output logic merge_own_last,
    output logic [STREAMS-1:0][W8_W-1:0] merge_h,
    output logic [STREAMS-1:0][CELL_W-1:0] merge_c,

    // A column of the step waits in a hold register
    output logic [QUEUE-1:0] slot_held
);

  // Engine side, flattened
  logic [ENGINES-1:0] in_valid;
  logic [ENGINES-1:0] in_ready;
  logic [ENGINES-1:0] in_take;
  logic [ENGINES-1:0][TAG_W-1:0] in_tag;
  logic [ENGINES-1:0][QUEUE-1:0] in_hit;
  logic [ENGINES-1:0][ROW_W-1:0] in_col;
  logic [ENGINES-1:0][DESTS-1:0] in_dest;
  logic [ENGINES-1:0] in_last;
  logic [ENGINES-1:0][STREAMS-1:0][W8_W-1:0] in_h;
  logic [ENGINES-1:0][STREAMS-1:0][CELL_W-1:0] in_c;

  // Hold registers
  logic [ENGINES-1:0] hold_valid;
  logic [ENGINES-1:0] hold_hit;
  logic [ENGINES-1:0] hold_owner;
  logic [ENGINES-1:0][ROW_W-1:0] hold_col;
  logic [ENGINES-1:0][DESTS-1:0] hold_dest;
  logic [ENGINES-1:0] hold_last;
  logic [ENGINES-1:0][STREAMS-1:0][W8_W-1:0] hold_h;
  logic [ENGINES-1:0][STREAMS-1:0][CELL_W-1:0] hold_c;

  // Column each engine offers: the hold register, or the bus when the hold is empty
  logic [ENGINES-1:0] offer_valid;
  logic [ENGINES-1:0] offer_owner;
  logic [ENGINES-1:0] offer_live;
  logic [ENGINES-1:0] offer_dead;
  logic [ENGINES-1:0] offer_next;
  logic [ENGINES-1:0] offer_taken;
  logic [ENGINES-1:0][ROW_W-1:0] offer_col;
  logic [ENGINES-1:0][DESTS-1:0] offer_dest;
  logic [ENGINES-1:0] offer_last;
  logic [ENGINES-1:0][STREAMS-1:0][W8_W-1:0] offer_h;
  logic [ENGINES-1:0][STREAMS-1:0][CELL_W-1:0] offer_c;

  // Dealt order per step
  logic [QUEUE-1:0][DIM_W-1:0] slot_unit;
  logic [QUEUE-1:0] slot_phase;
  logic [QUEUE-1:0] slot_merged;
  logic [QUEUE-1:0] slot_phase_end;
  logic [QUEUE-1:0] slot_step_end;
  logic order_slot;
  logic order_valid;
  logic merge_take;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign in_valid[e] = col[e].valid;
    assign in_tag[e] = col[e].tag;
    assign in_col[e] = col[e].col;
    assign in_dest[e] = DESTS'({col[e].wr_c, col[e].wr_out, col[e].wr_h});
    assign in_last[e] = col[e].last;
    assign in_h[e] = col[e].h;
    assign in_c[e] = col[e].c;
    assign in_ready[e] = !hold_valid[e];
    assign col[e].ready = in_ready[e];

    for (genvar s = 0; s < QUEUE; s++) begin : g_hit
      assign in_hit[e][s] = slot_valid[s] && (slot_tag[s] == in_tag[e]);
    end
  end

  // Step whose columns are merged now: the head, until all of its units are through
  always_comb begin
    order_slot = head;
    if (!slot_valid[head] || slot_merged[head] || slot_drop[head]) begin
      order_slot = ~head;
    end
  end

  assign order_valid = slot_valid[order_slot] && !slot_merged[order_slot] && !slot_drop[order_slot];
  assign merge_engine = ENGINE_W'(slot_unit[order_slot]);

  for (genvar s = 0; s < QUEUE; s++) begin : g_slot
    logic [DIM_W-1:0] phase_count;
    assign phase_count = slot_phase[s] ? slot_proj_units[s] : slot_gate_units[s];
    assign slot_phase_end[s] = (slot_unit[s] == phase_count - 1'b1);
    assign slot_step_end[s] = slot_phase_end[s] && (slot_phase[s] || (slot_proj_units[s] == '0));
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_offer
    assign offer_valid[e] = hold_valid[e] || in_valid[e];
    assign offer_owner[e] = hold_valid[e] ? hold_owner[e] : in_hit[e][1];
    assign offer_live[e] = offer_valid[e] && (hold_valid[e] ? hold_hit[e] : (in_hit[e] != '0)) &&
                           !slot_drop[offer_owner[e]];
    assign offer_dead[e] = offer_valid[e] && !offer_live[e];
    assign offer_next[e] = offer_live[e] && order_valid && (offer_owner[e] == order_slot) &&
                           (merge_engine == ENGINE_W'(e));
    assign offer_taken[e] = offer_next[e] && stage_free;
    assign offer_col[e] = hold_valid[e] ? hold_col[e] : in_col[e];
    assign offer_dest[e] = hold_valid[e] ? hold_dest[e] : in_dest[e];
    assign offer_last[e] = hold_valid[e] ? hold_last[e] : in_last[e];
    assign offer_h[e] = hold_valid[e] ? hold_h[e] : in_h[e];
    assign offer_c[e] = hold_valid[e] ? hold_c[e] : in_c[e];
    assign in_take[e] = in_valid[e] && in_ready[e];

    // A column that is neither merged nor discarded at once waits in the hold
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid[e] <= 1'b0;
      end else if (in_take[e]) begin
        hold_valid[e] <= !offer_taken[e] && !offer_dead[e];
      end else if (offer_taken[e] || offer_dead[e]) begin
        hold_valid[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (in_take[e]) begin
        hold_hit[e] <= in_hit[e] != '0;
        hold_owner[e] <= in_hit[e][1];
        hold_col[e] <= in_col[e];
        hold_dest[e] <= in_dest[e];
        hold_last[e] <= in_last[e];
        hold_h[e] <= in_h[e];
        hold_c[e] <= in_c[e];
      end
    end
  end

  // Only the engine of the next unit can offer it
  assign merge_valid = offer_next[merge_engine];
  assign merge_take = merge_valid && stage_free;
  assign merge_owner = order_slot;
  assign merge_col = offer_col[merge_engine];
  assign merge_dest = offer_dest[merge_engine];
  assign merge_last = slot_step_end[order_slot];
  assign merge_own_last = offer_last[merge_engine];
  assign merge_h = offer_h[merge_engine];
  assign merge_c = offer_c[merge_engine];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_unit   <= '0;
      slot_phase  <= '0;
      slot_merged <= '0;
    end else begin
      for (int s = 0; s < QUEUE; s++) begin
        if (merge_take && (order_slot == 1'(s))) begin
          if (slot_step_end[s]) begin
            slot_merged[s] <= 1'b1;
          end else if (slot_phase_end[s]) begin
            slot_unit[s]  <= '0;
            slot_phase[s] <= 1'b1;
          end else begin
            slot_unit[s] <= slot_unit[s] + 1'b1;
          end
        end
        if (slot_new[s]) begin
          slot_unit[s]   <= '0;
          slot_phase[s]  <= 1'b0;
          slot_merged[s] <= 1'b0;
        end
      end
    end
  end

  // A discarded column of a queued step still counts for the cycle after it is taken,
  // as a column in the stage would, so the step is not reported in that cycle
  logic [QUEUE-1:0] discard_hit;
  logic [QUEUE-1:0] slot_discard;

  always_comb begin
    discard_hit = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (in_take[e] && offer_dead[e]) begin
        discard_hit = discard_hit | in_hit[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_discard <= '0;
    end else begin
      slot_discard <= discard_hit;
    end
  end

  always_comb begin
    slot_held = slot_discard;
    for (int e = 0; e < ENGINES; e++) begin
      if (hold_valid[e] && hold_hit[e]) begin
        slot_held[hold_owner[e]] = 1'b1;
      end
    end
  end

endmodule
