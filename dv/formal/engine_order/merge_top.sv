// Proof harness of the column merge: the state manager's step queue with scheduler
// commands and kills, and engines that present columns of busy steps only
module engine_order_merge_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Scheduler
    input logic                  cmd_valid,
    input logic [   TAG_W-1:0]   cmd_tag,
    input layer_type_e           cmd_ltype,
    input logic [   DIM_W-1:0]   cmd_cells,
    input logic [   DIM_W-1:0]   cmd_proj,
    input logic                  kill_valid,
    input logic [   TAG_W-1:0]   kill_tag,

    // State manager around the merge
    input logic    [1:0] finish_free,
    input logic    [1:0] idle_free,
    input logic    [1:0] error_valid,
    input status_e [1:0] error_status,
    input logic          stage_free,

    // Cell updates
    input logic [ENGINES-1:0]                            col_valid,
    input logic [ENGINES-1:0][   TAG_W-1:0]              col_tag,
    input logic [ENGINES-1:0][   ROW_W-1:0]              col_col,
    input logic [ENGINES-1:0]                            col_wr_h,
    input logic [ENGINES-1:0]                            col_wr_out,
    input logic [ENGINES-1:0]                            col_wr_c,
    input logic [ENGINES-1:0]                            col_last,
    input logic [ENGINES-1:0][ STREAMS-1:0][  W8_W-1:0]  col_h,
    input logic [ENGINES-1:0][ STREAMS-1:0][CELL_W-1:0]  col_c,
    input logic [ENGINES-1:0][STEP_TAGS-1:0]             engine_quit
);

  localparam int DESTS = 3;

  typedef struct packed {
    logic [DIM_W-1:0] gate_units;
    logic [DIM_W-1:0] proj_units;
  } units_t;

  logic first_cycle = 1'b1;

  bnp_step_if step ();
  bnp_col_if col[ENGINES] ();

  units_t cmd_units;
  units_t [1:0] slot_units;
  logic head;
  logic push;
  logic push_index;
  logic pop;
  logic [1:0] slot_valid;
  logic [1:0] slot_new;
  logic [1:0] slot_drop;
  logic [1:0][TAG_W-1:0] slot_tag;
  logic [1:0][DIM_W-1:0] slot_gate_units;
  logic [1:0][DIM_W-1:0] slot_proj_units;
  logic [1:0] kill_hit;
  logic [1:0] finish;
  logic [1:0] idle;
  logic [1:0] slot_held;
  logic [1:0] last_out;

  logic merge_valid;
  logic [ENGINE_W-1:0] merge_engine;
  logic merge_owner;
  logic [ROW_W-1:0] merge_col;
  logic [DESTS-1:0] merge_dest;
  logic merge_last;
  logic merge_own_last;
  logic [STREAMS-1:0][W8_W-1:0] merge_h;
  logic [STREAMS-1:0][CELL_W-1:0] merge_c;

  logic [ENGINES-1:0][STEP_TAGS-1:0] busy;
  logic [STEP_TAGS-1:0] kill_seen;
  logic [ENGINES-1:0] col_take;

  // Start from reset
  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Step queue, fed as the state manager feeds it
  always_comb begin
    step.cmd = '0;
    step.cmd.tag = cmd_tag;
    step.cmd.ltype = cmd_ltype;
    step.cmd.cells = cmd_cells;
    step.cmd.proj = cmd_proj;
  end

  assign step.cmd_valid = cmd_valid;
  assign step.kill_valid = kill_valid;
  assign step.kill_tag = kill_tag;
  assign cmd_units = '{
      gate_units: phase_units(cmd_ltype, cmd_cells, cmd_proj, PH_GATE),
      proj_units: phase_units(cmd_ltype, cmd_cells, cmd_proj, PH_PROJ)
  };

  // A step finishes once its last column is merged, and a dropped one leaves when no
  // column of it waits in a hold
  assign finish = finish_free & last_out;
  assign idle = idle_free & ~slot_held;

  bnp_step_queue #(
      .payload_t(units_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_units),
      .finish(finish),
      .idle(idle),
      .error_valid(error_valid),
      .error_status(error_status),
      .head(head),
      .push(push),
      .push_index(push_index),
      .pop(pop),
      .entry_valid(slot_valid),
      .entry_tag(slot_tag),
      .entry_payload(slot_units),
      .entry_drop(slot_drop),
      .kill_hit(kill_hit)
  );

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_new[s] = push && (push_index == 1'(s));
    assign slot_gate_units[s] = slot_units[s].gate_units;
    assign slot_proj_units[s] = slot_units[s].proj_units;
  end

  // Cell updates
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign col[e].valid = col_valid[e];
    assign col[e].tag = col_tag[e];
    assign col[e].col = col_col[e];
    assign col[e].wr_h = col_wr_h[e];
    assign col[e].wr_out = col_wr_out[e];
    assign col[e].wr_c = col_wr_c[e];
    assign col[e].last = col_last[e];
    assign col[e].h = col_h[e];
    assign col[e].c = col_c[e];
    assign col_take[e] = col[e].valid && col[e].ready;
  end

  bnp_state_merge #(
      .QUEUE(2),
      .DESTS(DESTS)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .col(col),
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

  // An engine is busy with a step from its command until it hands over its last
  // column, or after a kill whenever it chooses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      kill_seen <= '0;
      last_out <= '0;
    end else begin
      for (int t = 0; t < STEP_TAGS; t++) begin
        if (kill_valid && (kill_tag == TAG_W'(t))) begin
          kill_seen[t] <= 1'b1;
        end
        for (int e = 0; e < ENGINES; e++) begin
          if ((col_take[e] && (col_tag[e] == TAG_W'(t)) && col_last[e])
              || (kill_seen[t] && engine_quit[e][t])) begin
            busy[e][t] <= 1'b0;
          end
        end
        if (push && (cmd_tag == TAG_W'(t))) begin
          kill_seen[t] <= kill_valid && (kill_tag == TAG_W'(t));
          for (int e = 0; e < ENGINES; e++) begin
            busy[e][t] <= engine_has_units(cmd_units.gate_units, e)
                || engine_has_units(cmd_units.proj_units, e);
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (merge_valid && stage_free && merge_last && (merge_owner == 1'(s))) begin
          last_out[s] <= 1'b1;
        end
        if (slot_new[s]) begin
          last_out[s] <= 1'b0;
        end
      end
    end
  end

  // Scheduler: every unit ready, a tag reused only after every unit reported it, and
  // the layer fields of a descriptor that passed validation
  always @(*) begin
    if (rst_n) begin
      if (cmd_valid) begin
        assume (step.cmd_ready);
        assume (!busy[0][cmd_tag] && !busy[1][cmd_tag]);
        assume (!(slot_valid[0] && (slot_tag[0] == cmd_tag)));
        assume (!(slot_valid[1] && (slot_tag[1] == cmd_tag)));
        assume ((cmd_cells != '0) && (32'(cmd_cells) <= MAX_ROWS));
        if (cmd_ltype == LT_PLSTM) begin
          assume ((cmd_proj != '0) && (32'(cmd_proj) <= MAX_ROWS));
        end else begin
          assume (cmd_proj == '0);
        end
      end
      assume (!col_valid[0] || busy[0][col_tag[0]]);
      assume (!col_valid[1] || busy[1][col_tag[1]]);
    end
  end

  // Inductive invariants of the queue
  logic [1:0] slot_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_ok[s] = !slot_valid[s] || ((slot_gate_units[s] != '0)
          && (32'(slot_gate_units[s]) <= MAX_ROWS) && (32'(slot_proj_units[s]) <= MAX_ROWS)
          && (!u_queue.finished[s] || last_out[s]) && (!last_out[s] || u_merge.slot_merged[s]));
    end
  end

  always @(*) begin
    if (rst_n) begin
      queue_tags :
      assert (!(slot_valid[0] && slot_valid[1]) || (slot_tag[0] != slot_tag[1]));
      queue_head : assert (slot_valid[head] || !slot_valid[!head]);
      queue_slots : assert (&slot_ok);
    end
  end

endmodule
