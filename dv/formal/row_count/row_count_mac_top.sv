// MAC array half of the row count proof: bnp_mac as row engine ENGINE alone, with free
// step commands, kills, operand buffer state and row acceptance, and a group stream held
// to the rules that the decoder half proves
module row_count_mac_top
  import bnp_pkg::*;
  import row_count_pkg::*;
#(
    parameter int PART = PART_ALL,
    parameter int ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  kill_valid,
    input logic      [TAG_W-1:0] kill_tag,

    input logic    grp_valid,
    input wgroup_t group,

    input logic             gate_ready,
    input logic [TAG_W-1:0] gate_tag,
    input logic             gate_half,
    input logic             proj_ready,
    input logic [TAG_W-1:0] proj_tag,
    input logic             proj_half,
    input logic             row_ready
);

  // One reset in the first cycle, free resets after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  bnp_step_if step ();
  bnp_wgrp_if grp ();
  bnp_opread_if rd ();
  bnp_row_if row ();

  assign step.cmd_valid = cmd_valid;
  assign step.cmd = cmd;
  assign step.kill_valid = kill_valid;
  assign step.kill_tag = kill_tag;

  assign grp.valid = grp_valid;
  assign grp.group = group;

  assign rd.rd_data = '0;
  assign rd.gate_ready = gate_ready;
  assign rd.gate_tag = gate_tag;
  assign rd.gate_half = gate_half;
  assign rd.proj_ready = proj_ready;
  assign rd.proj_tag = proj_tag;
  assign rd.proj_half = proj_half;
  assign row.ready = row_ready;

  bnp_mac #(
      .ENGINE(ENGINE)
  ) u_mac (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .grp  (grp),
      .rd   (rd),
      .row  (row)
  );

  // The weight decoder's side of the scheduler rules is left out, which allows more
  // command orders than the scheduler gives
  row_count_env u_env (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .wdec_ready(step.cmd_ready),
      .mac_ready (step.cmd_ready),
      .wdec_done (step.done_valid),
      .wdec_tag  (step.done_tag),
      .mac_done  (step.done_valid),
      .mac_tag   (step.done_tag)
  );

  row_count_groups #(
      .ASSUME_RULES(1'b1),
      .ENGINE      (ENGINE)
  ) u_groups (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .kill_valid(kill_valid),
      .kill_tag  (kill_tag),
      .grp_valid (grp.valid),
      .grp_ready (grp.ready),
      .group     (grp.group)
  );

  row_count_rows #(
      .ENGINE(ENGINE)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd        (cmd),
      .fields     (u_groups.fields),
      .acc_valid  (u_mac.stage_valid[4]),
      .acc_tag    (u_mac.stage[4].tag),
      .acc_sor    (u_mac.stage[4].sor),
      .acc_eor    (u_mac.stage[4].eor),
      .acc_meta   (u_mac.stage[4].meta),
      .row_valid  (row.valid),
      .row_ready  (row.ready),
      .row_meta   (row.meta),
      .done_valid (step.done_valid),
      .done_tag   (step.done_tag),
      .done_status(step.done_status)
  );

  // The proof is not vacuous: a step is reported OK after its rows, and a row of a
  // step leaves while a killed one drains. On engine 1 a step without a unit there is
  // reported OK as well.
  always_comb begin
    if (rst_n) begin
      c_done_ok : cover (step.done_valid && (step.done_status == ST_OK) &&
                         !empty_of(u_groups.fields[step.done_tag]));
      c_row_past_kill : cover (row.valid && row.ready && (u_mac.dead != '0));
    end
  end

  if (ENGINE > 0) begin : g_empty_cover
    always_comb begin
      if (rst_n) begin
        c_done_empty : cover (step.done_valid && (step.done_status == ST_OK) &&
                              empty_of(u_groups.fields[step.done_tag]));
      end
    end
  end

  // Auxiliary invariants of the induction

  // The task of one part asserts that part's invariants and assumes the other parts only
  // as they stood a cycle earlier, which is what a single induction over all of them
  // assumes too. If some part first failed in cycle t, every other part held up to t - 1,
  // so the failing part's own task rules out t. PART_ALL asserts every part and assumes
  // none, and PART_ROWS asserts none of them.
  logic [PARTS-1:PART_QUEUE] held;
  logic [PARTS-1:PART_QUEUE] held_before;

  // The delay is this register rather than chformal -delay, because the prep step of
  // SymbiYosys (chformal -early) would take such a delay out again and leave the parts
  // assuming each other in the same cycle. It has no reset: its first value is free, and
  // the assumption then binds only this register.
  always_ff @(posedge clk) begin
    held_before <= held;
  end

  always_comb begin
    for (int p = PART_QUEUE; p < PARTS; p++) begin
      if ((PART != PART_ALL) && (PART != p)) begin
        assume (held_before[p]);
      end
    end
  end

  // Each invariant is an assertion of its own in the tasks that assert its part, which
  // the solver takes much better than one assertion of the part's conjunction.
`define ROW_COUNT_INV(part, cond) \
  if ((PART == PART_ALL) || (PART == (part))) assert (cond); \
  if (!(cond)) held[part] = 1'b0;

  // Same sizes as in bnp_mac
  localparam int SKID_BY_SIZE = 4096 / (STREAMS * 2 * ACC_W);
  localparam int SKID_ROWS = (SKID_BY_SIZE < 1) ? 1 : ((SKID_BY_SIZE > 8) ? 8 : SKID_BY_SIZE);
  localparam int SKID_PTR_W = (SKID_ROWS > 1) ? $clog2(SKID_ROWS) : 1;
  localparam int PIPE_STAGES = 5;

  // Slots oldest first: hold, skid rows, bias, accumulator run, stages, issue, skid group
  localparam int SLOT_BIAS = SKID_ROWS + 1;
  localparam int SLOT_RUN = SKID_ROWS + 2;
  localparam int SLOT_STAGE = SKID_ROWS + 3;
  localparam int SLOT_S0 = SLOT_STAGE + PIPE_STAGES;
  localparam int SLOT_SPARE = SLOT_S0 + 1;
  localparam int SLOTS = SLOT_SPARE + 1;

  typedef struct packed {
    logic valid;
    logic row;
    logic sor;
    logic eor;
    row_meta_t meta;
    logic [TAG_W-1:0] tag;
    logic [K_W-1:0] count;
  } slot_t;

  // MAC array state
  logic [1:0] valid;
  logic [1:0][TAG_W-1:0] entry_tag;
  logic [1:0] dead;
  logic [1:0] proj_rows;
  logic [1:0] empty;
  logic [1:0] finished;
  logic [1:0] finish;
  logic [1:0] failed;
  logic spare_valid;
  wgroup_t spare;
  logic s0_valid;
  logic s0_take;
  wgroup_t s0;
  logic [PIPE_STAGES-1:0] stage_valid;
  logic [PIPE_STAGES-1:0][TAG_W-1:0] stage_tag;
  logic [PIPE_STAGES-1:0] stage_sor;
  logic [PIPE_STAGES-1:0] stage_eor;
  row_meta_t [PIPE_STAGES-1:0] stage_meta;
  logic bias_valid;
  row_meta_t bias_meta;
  logic hold_valid;
  row_meta_t hold_meta;
  logic [SKID_ROWS-1:0] skid_valid;
  row_meta_t [SKID_ROWS-1:0] skid_meta;
  logic [SKID_PTR_W-1:0] skid_rd;
  logic [SKID_PTR_W-1:0] skid_wr;
  logic [SKID_PTR_W:0] skid_count;
  logic [SKID_PTR_W+1:0] owed;

  assign valid = u_mac.valid;
  assign entry_tag = u_mac.entry_tag;
  assign dead = u_mac.dead;
  assign proj_rows = {u_mac.entry_share[1].proj_rows, u_mac.entry_share[0].proj_rows};
  assign empty = {u_mac.entry_share[1].empty, u_mac.entry_share[0].empty};
  assign finished = u_mac.u_queue.finished;
  assign finish = u_mac.finish;
  assign failed = u_mac.u_queue.failed;
  assign spare_valid = u_mac.spare_valid;
  assign spare = u_mac.spare;
  assign s0_valid = u_mac.s0_valid;
  assign s0_take = u_mac.s0_take;
  assign s0 = u_mac.s0;
  assign stage_valid = u_mac.stage_valid;
  assign bias_valid = u_mac.bias_valid;
  assign bias_meta = u_mac.bias_meta;
  assign hold_valid = u_mac.hold_valid;
  assign hold_meta = u_mac.hold.meta;
  assign skid_valid = u_mac.skid_valid;
  assign skid_rd = u_mac.skid_rd;
  assign skid_wr = u_mac.skid_wr;
  assign skid_count = u_mac.skid_count;
  assign owed = u_mac.owed;

  for (genvar i = 0; i < PIPE_STAGES; i++) begin : g_stage
    assign stage_tag[i]  = u_mac.stage[i].tag;
    assign stage_sor[i]  = u_mac.stage[i].sor;
    assign stage_eor[i]  = u_mac.stage[i].eor;
    assign stage_meta[i] = u_mac.stage[i].meta;
  end

  for (genvar k = 0; k < SKID_ROWS; k++) begin : g_skid
    assign skid_meta[k] = u_mac.skid_meta[k];
  end

  // Skid rows oldest first, shifted on every pop. The invariants below read this copy,
  // which equals the skid rows from the read pointer on, instead of the rotated RAM.
  row_meta_t [SKID_ROWS-1:0] queued_meta;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SKID_ROWS; k++) begin
      if (u_mac.skid_pop && (k < SKID_ROWS - 1)) begin
        queued_meta[k] <= queued_meta[k+1];
      end
      if (u_mac.skid_push && (k == 32'(skid_count) - 32'(u_mac.skid_pop))) begin
        queued_meta[k] <= bias_meta;
      end
    end
  end

  // Interface and checker state
  fields_t [STEP_TAGS-1:0] fields;
  logic [STEP_TAGS-1:0] open;
  logic [STEP_TAGS-1:0] final_taken;
  logic [STEP_TAGS-1:0] row_open;
  row_meta_t [STEP_TAGS-1:0] next_meta;
  logic last_open;
  logic [TAG_W-1:0] last_tag;
  logic [K_W-1:0] last_count;
  logic [K_W-1:0] take_count;

  assign fields = u_groups.fields;
  assign open = u_groups.open;
  assign final_taken = u_groups.final_taken;
  assign row_open = u_groups.row_open;
  assign next_meta = u_groups.next_meta;
  assign last_open = u_groups.last_open;
  assign last_tag = u_groups.last_tag;
  assign last_count = u_groups.last_count;
  assign take_count = u_groups.take_count;

  // Group counts carried with each group
  logic [K_W-1:0] spare_count;
  logic [K_W-1:0] s0_count;
  logic [PIPE_STAGES-1:0][K_W-1:0] stage_count;

  always_ff @(posedge clk) begin
    if (s0_take) begin
      s0_count <= spare_valid ? spare_count : take_count;
    end
    if (!s0_take && !spare_valid && grp.valid) begin
      spare_count <= take_count;
    end
    stage_count <= {stage_count[PIPE_STAGES-2:0], s0_count};
  end

  function automatic logic tag_dead(input logic [TAG_W-1:0] t);
    return (valid[0] && dead[0] && (entry_tag[0] == t)) ||
        (valid[1] && dead[1] && (entry_tag[1] == t));
  endfunction

  function automatic logic tag_held(input logic [TAG_W-1:0] t);
    return (valid[0] && (entry_tag[0] == t)) || (valid[1] && (entry_tag[1] == t));
  endfunction

  function automatic slot_t row_slot(input logic slot_valid, input row_meta_t meta);
    return
    '{
        valid: slot_valid,
        row: 1'b1,
        sor: 1'b0,
        eor: 1'b1,
        meta: meta,
        tag: meta.tag,
        count: groups_of(fields[meta.tag], meta)
    }
    ;
  endfunction

  slot_t [SLOTS-1:0] slot;

  always_comb begin
    slot = '0;
    slot[0] = row_slot(hold_valid, hold_meta);
    for (int k = 0; k < SKID_ROWS; k++) begin
      slot[1+k] = row_slot(k < 32'(skid_count), queued_meta[k]);
    end
    slot[SLOT_BIAS] = row_slot(bias_valid, bias_meta);
    slot[SLOT_RUN] = '{
        valid: u_rows.acc_open && tag_held(u_rows.run_tag),
        row: 1'b0,
        sor: u_rows.acc_count == K_W'(1),
        eor: 1'b0,
        meta: u_rows.run_meta,
        tag: u_rows.run_tag,
        count: u_rows.acc_count
    };
    for (int i = 0; i < PIPE_STAGES; i++) begin
      slot[SLOT_STAGE+i] = '{
          valid: stage_valid[PIPE_STAGES-1-i],
          row: 1'b0,
          sor: stage_sor[PIPE_STAGES-1-i],
          eor: stage_eor[PIPE_STAGES-1-i],
          meta: stage_meta[PIPE_STAGES-1-i],
          tag: stage_tag[PIPE_STAGES-1-i],
          count: stage_count[PIPE_STAGES-1-i]
      };
    end
    slot[SLOT_S0] = '{
        valid: s0_valid,
        row: 1'b0,
        sor: s0.sor,
        eor: s0.eor,
        meta: s0.row,
        tag: s0.tag,
        count: s0_count
    };
    slot[SLOT_SPARE] = '{
        valid: spare_valid,
        row: 1'b0,
        sor: spare.sor,
        eor: spare.eor,
        meta: spare.row,
        tag: spare.tag,
        count: spare_count
    };
  end

  // Queue entries and their steps
  always_comb begin
    held[PART_QUEUE] = 1'b1;
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        if (valid[e]) begin
          `ROW_COUNT_INV(PART_QUEUE, u_env.mac_busy[entry_tag[e]])
          `ROW_COUNT_INV(PART_QUEUE, fields_ok(fields[entry_tag[e]]))
          if (open[entry_tag[e]]) begin
            `ROW_COUNT_INV(PART_QUEUE, row_ok(fields[entry_tag[e]], next_meta[entry_tag[e]]) &&
                                       (next_meta[entry_tag[e]].tag == entry_tag[e]))
          end
          `ROW_COUNT_INV(PART_QUEUE, proj_rows[e] == has_proj(fields[entry_tag[e]]))
          `ROW_COUNT_INV(PART_QUEUE, empty[e] == empty_of(fields[entry_tag[e]]))
          if (empty[e]) begin
            `ROW_COUNT_INV(PART_QUEUE, u_rows.out_done[entry_tag[e]] && final_taken[entry_tag[e]])
          end
          `ROW_COUNT_INV(PART_QUEUE, open[entry_tag[e]] == !(dead[e] || final_taken[entry_tag[e]]))
          if (finished[e] || finish[e]) begin
            `ROW_COUNT_INV(PART_QUEUE, u_rows.out_done[entry_tag[e]])
          end
          if (u_rows.out_done[entry_tag[e]]) begin
            `ROW_COUNT_INV(PART_QUEUE, final_taken[entry_tag[e]])
          end
        end
        `ROW_COUNT_INV(PART_QUEUE, !failed[e])
      end
      `ROW_COUNT_INV(PART_QUEUE, !(valid[0] && valid[1] && (entry_tag[0] == entry_tag[1])))
      `ROW_COUNT_INV(PART_QUEUE, !step.done_valid || (u_env.mac_busy[step.done_tag] &&
                                 !(valid[0] && (entry_tag[0] == step.done_tag)) &&
                                 !(valid[1] && (entry_tag[1] == step.done_tag))))
      for (int t = 0; t < STEP_TAGS; t++) begin
        `ROW_COUNT_INV(PART_QUEUE, !open[t] || tag_held(TAG_W'(t)))
        `ROW_COUNT_INV(PART_QUEUE, !final_taken[t] || (!open[t] && !row_open[t]))
      end
    end
  end

  // Every item belongs to a step in the queue and is a group or row that step can have
  always_comb begin
    held[PART_SLOTS] = 1'b1;
    if (rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot[k].valid) begin
          `ROW_COUNT_INV(PART_SLOTS, tag_held(slot[k].tag) && (slot[k].meta.tag == slot[k].tag))
          `ROW_COUNT_INV(PART_SLOTS, !u_rows.out_done[slot[k].tag])
          `ROW_COUNT_INV(PART_SLOTS, row_ok(fields[slot[k].tag], slot[k].meta))
          `ROW_COUNT_INV(PART_SLOTS, slot[k].count != '0)
          `ROW_COUNT_INV(PART_SLOTS, slot[k].count <= groups_of(fields[slot[k].tag], slot[k].meta))
          `ROW_COUNT_INV(PART_SLOTS, slot[k].row || (slot[k].sor == (slot[k].count == K_W'(1))))
          `ROW_COUNT_INV(PART_SLOTS, slot[k].eor == (slot[k].count ==
                                     groups_of(fields[slot[k].tag], slot[k].meta)))
        end
      end
      if (s0_valid) begin
        `ROW_COUNT_INV(PART_SLOTS, s0.phase == phase_of(s0.row))
      end
      if (spare_valid) begin
        `ROW_COUNT_INV(PART_SLOTS, spare.phase == phase_of(spare.row))
      end
      `ROW_COUNT_INV(PART_SLOTS, !u_rows.acc_open || (u_rows.run_meta.tag == u_rows.run_tag))
    end
  end

  // A step's final row, or the last group of it, is the newest item of its step inside,
  // and its final group has been taken at the interface
  always_comb begin
    held[PART_FINAL] = 1'b1;
    if (rst_n) begin
      for (int p = 0; p < SLOTS; p++) begin
        if (slot[p].valid && slot[p].eor && final_of(fields[slot[p].tag], slot[p].meta)) begin
          `ROW_COUNT_INV(PART_FINAL, final_taken[slot[p].tag])
          for (int q = p + 1; q < SLOTS; q++) begin
            `ROW_COUNT_INV(PART_FINAL, !slot[q].valid || (slot[q].tag != slot[p].tag))
          end
        end
      end
    end
  end

  // Groups reach the accumulators as one row at a time: a group that does not start a
  // row continues the group before it. Groups of a killed step past the issue stage
  // still reach the accumulators.
  always_comb begin
    held[PART_RUNS] = 1'b1;
    if (rst_n) begin
      logic  seen;
      slot_t ahead;
      seen  = 1'b0;
      ahead = '0;
      for (int k = SLOT_RUN; k < SLOTS; k++) begin
        if (slot[k].valid && ((k < SLOT_S0) || !tag_dead(slot[k].tag))) begin
          if (!slot[k].sor && (k != SLOT_RUN)) begin
            `ROW_COUNT_INV(PART_RUNS, seen && !ahead.eor && (slot[k].tag == ahead.tag) &&
                                      (slot[k].meta == ahead.meta) &&
                                      (slot[k].count == ahead.count + 1'b1))
          end
          seen  = 1'b1;
          ahead = slot[k];
        end
      end

      // The last group taken is the newest one inside
      if (last_open && open[last_tag]) begin
        `ROW_COUNT_INV(PART_RUNS, seen && (ahead.tag == last_tag) && !ahead.eor &&
                                  (ahead.meta == next_meta[last_tag]) &&
                                  (ahead.count == last_count))
      end
    end
  end

  // Where each step stands past the accumulators: the row after the last one whose
  // final group was accumulated, and whether that was the step's final row
  row_meta_t [STEP_TAGS-1:0] acc_next;
  logic [STEP_TAGS-1:0] acc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done <= '0;
    end else begin
      if (stage_valid[PIPE_STAGES-1] && stage_eor[PIPE_STAGES-1]) begin
        acc_next[stage_tag[PIPE_STAGES-1]] <= next_row(
            fields[stage_tag[PIPE_STAGES-1]], stage_meta[PIPE_STAGES-1]
        );
        if (final_of(fields[stage_tag[PIPE_STAGES-1]], stage_meta[PIPE_STAGES-1])) begin
          acc_done[stage_tag[PIPE_STAGES-1]] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        acc_next[cmd.tag] <= first_row(cmd.tag, fields_of(cmd, ENGINE), 1'b0);
        acc_done[cmd.tag] <= empty_of(fields_of(cmd, ENGINE));
      end
    end
  end

  // The finished rows of a live step, oldest first, continue its row sequence from the
  // next row to leave the array up to the next row to finish accumulating. We cut the
  // chain there, so neither half spans every slot.
  always_comb begin
    held[PART_ROW_CHAIN] = 1'b1;
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        logic [TAG_W-1:0] t;
        logic seen;
        row_meta_t newest;
        t = entry_tag[e];
        seen = 1'b0;
        newest = '0;
        if (valid[e] && !dead[e]) begin
          for (int k = 0; k < SLOT_RUN; k++) begin
            if (slot[k].valid && (slot[k].tag == t)) begin
              if (!seen) begin
                `ROW_COUNT_INV(PART_ROW_CHAIN, !u_rows.out_done[t] &&
                                               (slot[k].meta == u_rows.out_next[t]))
              end else begin
                `ROW_COUNT_INV(PART_ROW_CHAIN, !final_of(fields[t], newest) &&
                                               (slot[k].meta == next_row(fields[t], newest)))
              end
              seen   = 1'b1;
              newest = slot[k].meta;
            end
          end
          if (seen) begin
            `ROW_COUNT_INV(PART_ROW_CHAIN, (acc_next[t] == next_row(fields[t], newest)) &&
                                           (acc_done[t] == final_of(fields[t], newest)))
          end else begin
            `ROW_COUNT_INV(PART_ROW_CHAIN, (acc_next[t] == u_rows.out_next[t]) &&
                                           (acc_done[t] == u_rows.out_done[t]))
          end
        end
      end
    end
  end

  // The groups of a live step, oldest first, continue its row sequence from the next row
  // to finish accumulating up to its place at the interface
  always_comb begin
    held[PART_GROUP_CHAIN] = 1'b1;
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        logic [TAG_W-1:0] t;
        logic seen;
        slot_t ahead;
        t = entry_tag[e];
        seen = 1'b0;
        ahead = '0;
        if (valid[e] && !dead[e]) begin
          for (int k = SLOT_RUN; k < SLOTS; k++) begin
            if (slot[k].valid && (slot[k].tag == t)) begin
              if (!seen) begin
                `ROW_COUNT_INV(PART_GROUP_CHAIN, !acc_done[t] && (slot[k].meta == acc_next[t]))
              end else if (ahead.eor) begin
                `ROW_COUNT_INV(PART_GROUP_CHAIN, !final_of(fields[t], ahead.meta) && slot[k].sor &&
                                                 (slot[k].meta == next_row(fields[t], ahead.meta)))
              end else begin
                `ROW_COUNT_INV(PART_GROUP_CHAIN, (slot[k].meta == ahead.meta) && !slot[k].sor &&
                                                 (slot[k].count == ahead.count + 1'b1))
              end
              seen  = 1'b1;
              ahead = slot[k];
            end
          end
          if (!seen) begin
            `ROW_COUNT_INV(PART_GROUP_CHAIN, acc_done[t] ? final_taken[t] :
                                             ((row_open[t] || !final_taken[t]) &&
                                              (acc_next[t] == next_meta[t])))
          end else if (ahead.eor) begin
            // A row may have been left open behind it by a step the decoder stopped.
            if (final_of(fields[t], ahead.meta)) begin
              `ROW_COUNT_INV(PART_GROUP_CHAIN, final_taken[t])
            end else begin
              `ROW_COUNT_INV(PART_GROUP_CHAIN, !final_taken[t] &&
                                               (next_meta[t] == next_row(fields[t], ahead.meta)))
            end
          end else begin
            `ROW_COUNT_INV(PART_GROUP_CHAIN, row_open[t] && (next_meta[t] == ahead.meta))
          end
        end
      end
    end
  end

  // Each read stage against the accumulate-stage counter: a group that does not start a
  // row continues the next older group in flight, or the run already accumulating
  always_comb begin
    held[PART_STAGES] = 1'b1;
    for (int i = 0; i < PIPE_STAGES; i++) begin
      if (rst_n && stage_valid[i]) begin
        logic [TAG_W-1:0] older_tag;
        row_meta_t older_meta;
        logic older_eor;
        logic [K_W-1:0] older_count;
        logic [K_W-1:0] groups;
        logic linked;
        older_tag   = u_rows.run_tag;
        older_meta  = u_rows.run_meta;
        older_eor   = !u_rows.acc_open;
        older_count = u_rows.acc_count;
        for (int j = PIPE_STAGES - 1; j > i; j--) begin
          if (stage_valid[j]) begin
            older_tag   = stage_tag[j];
            older_meta  = stage_meta[j];
            older_eor   = stage_eor[j];
            older_count = stage_count[j];
          end
        end
        groups = groups_of(fields[stage_tag[i]], stage_meta[i]);
        linked = tag_held(stage_tag[i]) && (stage_meta[i].tag == stage_tag[i]);
        linked &= (stage_count[i] != '0) && (stage_count[i] <= groups);
        linked &= (stage_sor[i] == (stage_count[i] == K_W'(1)));
        linked &= (stage_eor[i] == (stage_count[i] == groups));
        if (!stage_sor[i]) begin
          linked &= !older_eor && (older_tag == stage_tag[i]) && (older_meta == stage_meta[i]);
          linked &= (older_count + 1'b1 == stage_count[i]);
        end
        `ROW_COUNT_INV(PART_STAGES, linked)
      end
    end
  end

  // Skid rows, and a row credit for every row past its last read
  always_comb begin
    held[PART_PIPE] = 1'b1;
    if (rst_n) begin
      `ROW_COUNT_INV(PART_PIPE, 32'(owed) == 32'($countones(stage_valid & stage_eor)) +
                                32'(bias_valid) + 32'(skid_count) + 32'(hold_valid))
      `ROW_COUNT_INV(PART_PIPE, 32'(owed) <= SKID_ROWS + 1)
      `ROW_COUNT_INV(PART_PIPE, 32'(skid_count) <= SKID_ROWS)
      `ROW_COUNT_INV(PART_PIPE, skid_wr == skid_rd + SKID_PTR_W'(skid_count))
      `ROW_COUNT_INV(PART_PIPE, (skid_count == '0) || hold_valid)
      for (int k = 0; k < SKID_ROWS; k++) begin
        `ROW_COUNT_INV(PART_PIPE, skid_valid[SKID_PTR_W'(skid_rd+SKID_PTR_W'(k))] ==
                                  (k < 32'(skid_count)))
        if (k < 32'(skid_count)) begin
          `ROW_COUNT_INV(PART_PIPE, skid_meta[SKID_PTR_W'(skid_rd+SKID_PTR_W'(k))] ==
                                    queued_meta[k])
        end
      end
    end
  end

`undef ROW_COUNT_INV

endmodule
