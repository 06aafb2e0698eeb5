// Decoder half of the row count proof: bnp_wdec alone, with free step commands, kills,
// DMA beats and the ready of both MAC arrays, asserting the group stream rules of each
// engine and that a step reported OK has handed over each engine's final group
module row_count_wdec_top
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
  import row_count_pkg::*;
#(
    parameter int PART = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  kill_valid,
    input logic      [TAG_W-1:0] kill_tag,

    input logic                      wgt_req_ready,
    input logic                      wgt_beat_valid,
    input logic     [AXI_DATA_W-1:0] wgt_beat_data,
    input logic                      wgt_beat_last,
    input dma_err_e                  wgt_beat_err,
    input logic                      bias_req_ready,
    input logic                      bias_beat_valid,
    input logic                      bias_beat_last,
    input dma_err_e                  bias_beat_err,

    input logic [ENGINES-1:0] grp_ready
);

  // Parts of the proof, each a task of its own, and all of them at once
  localparam int PART_ALL = 0;
  localparam int PART_RULES = 1;
  localparam int PART_WALK_0 = 2;
  localparam int PART_WALK_1 = 3;
  localparam int PART_STATE = 4;
  localparam int PARTS = 5;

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
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_wgrp_if grp[ENGINES] ();

  assign step.cmd_valid = cmd_valid;
  assign step.cmd = cmd;
  assign step.kill_valid = kill_valid;
  assign step.kill_tag = kill_tag;

  assign wgt_rd.req_ready = wgt_req_ready;
  assign wgt_rd.beat_valid = wgt_beat_valid;
  assign wgt_rd.beat_data = wgt_beat_data;
  assign wgt_rd.beat_last = wgt_beat_last;
  assign wgt_rd.beat_err = wgt_beat_err;
  assign bias_rd.req_ready = bias_req_ready;
  assign bias_rd.beat_valid = bias_beat_valid;
  assign bias_rd.beat_data = '0;
  assign bias_rd.beat_last = bias_beat_last;
  assign bias_rd.beat_err = bias_beat_err;

  for (genvar e = 0; e < ENGINES; e++) begin : g_ready
    assign grp[e].ready = grp_ready[e];
  end

  // The group queues are cut to a depth of eight, at which their walk below stays small
  localparam int GROUP_QUEUE_PROOF_DEPTH = 8;
  defparam u_wdec.g_queue[0].u_group_queue.DEPTH = GROUP_QUEUE_PROOF_DEPTH;
  defparam u_wdec.g_queue[1].u_group_queue.DEPTH = GROUP_QUEUE_PROOF_DEPTH;

  bnp_wdec u_wdec (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step),
      .wgt_rd (wgt_rd),
      .bias_rd(bias_rd),
      .grp    (grp)
  );

  // The MAC array's side of the scheduler rules is left out, which allows more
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

  for (genvar e = 0; e < ENGINES; e++) begin : g_rules
    row_count_groups #(
        .ASSUME_RULES(1'b0),
        .ENGINE      (e)
    ) u_groups (
        .clk       (clk),
        .rst_n     (rst_n),
        .cmd_valid (cmd_valid),
        .cmd       (cmd),
        .kill_valid(kill_valid),
        .kill_tag  (kill_tag),
        .grp_valid (grp[e].valid),
        .grp_ready (grp[e].ready),
        .group     (grp[e].group)
    );
  end

  // Step reported OK only after each engine's final group
  if ((PART == PART_ALL) || (PART == PART_RULES)) begin : g_done_check
    always_comb begin
      if (rst_n && step.done_valid && (step.done_status == ST_OK)) begin
        a_done_final_0 : assert (g_rules[0].u_groups.final_taken[step.done_tag]);
        a_done_final_1 : assert (g_rules[1].u_groups.final_taken[step.done_tag]);
      end
    end
  end

  // The checks are not vacuous: a step is reported OK, a projection row ends on each
  // engine, and a pair of groups goes to both engines in one cycle
  always_comb begin
    if (rst_n) begin
      c_done_ok : cover (step.done_valid && (step.done_status == ST_OK));
      c_proj_row_0 :
      cover (grp[0].valid && grp[0].ready && (grp[0].group.phase == PH_PROJ) && grp[0].group.eor);
      c_proj_row_1 :
      cover (grp[1].valid && grp[1].ready && (grp[1].group.phase == PH_PROJ) && grp[1].group.eor);
      c_split_pair : cover (u_wdec.queue_push[0][0] && u_wdec.queue_push[1][0]);
    end
  end

  // Auxiliary invariants of the induction. Each engine's groups on their way out are
  // walked oldest first (group queue output places, the bank read in flight, the banks
  // from the read pointer, then the check stage), and each one must continue the one
  // before it of its step, or the step's place at the interface. What is left after the
  // walk must be where the unpacker stands for that engine.
  localparam int QDEPTH = GROUP_QUEUE_PROOF_DEPTH;
  localparam int QPTR_W = $clog2(QDEPTH);
  localparam int ITEMS = 3 + 1 + QDEPTH + 2;

  typedef struct packed {
    logic valid;
    logic index;
    wgroup_t group;
  } item_t;

  // Decoder state
  logic [1:0] valid;
  logic [1:0][TAG_W-1:0] entry_tag;
  entry_t [1:0] entry;
  logic [1:0] drop;
  logic [1:0] killed;
  logic [1:0] failed;
  logic [1:0] finished;
  status_e [1:0] status;
  logic [1:0] unpacked;
  logic head;
  logic [1:0] un_state;
  logic un_index;
  logic un_matrix;
  row_kind_e un_kind;
  logic un_final_matrix;
  logic [K_W-1:0] un_in_row;
  logic [ROW_W-1:0] un_row;
  logic [1:0] un_gate;
  logic [ROW_W-1:0] un_unit;
  logic [ROW_W-1:0] un_last_row;
  logic [1:0] un_last_gate;
  logic [ROW_W-1:0] un_tail;
  logic [K_W-1:0] un_row_groups;
  logic [1:0] chk_live;
  logic chk_pick;
  logic [1:0] chk_engine;
  wgroup_t [1:0] chk_group;

  assign valid = u_wdec.valid;
  assign entry_tag = u_wdec.entry_tag;
  assign entry = u_wdec.entry;
  assign drop = u_wdec.drop;
  assign killed = u_wdec.u_queue.killed;
  assign failed = u_wdec.u_queue.failed;
  assign finished = u_wdec.u_queue.finished;
  assign status = u_wdec.u_queue.status;
  assign unpacked = u_wdec.unpacked;
  assign head = u_wdec.head;
  assign un_state = u_wdec.u_unpack.un_state;
  assign un_index = u_wdec.u_unpack.un_index;
  assign un_matrix = u_wdec.u_unpack.un_matrix;
  assign un_kind = u_wdec.u_unpack.un_kind;
  assign un_final_matrix = u_wdec.u_unpack.un_final_matrix;
  assign un_in_row = u_wdec.u_unpack.un_place.in_row;
  assign un_row = u_wdec.u_unpack.un_place.row;
  assign un_gate = u_wdec.u_unpack.un_place.gate;
  assign un_unit = u_wdec.u_unpack.un_place.unit_index;
  assign un_last_row = u_wdec.u_unpack.un_last_row;
  assign un_last_gate = u_wdec.u_unpack.un_last_gate;
  assign un_tail = u_wdec.u_unpack.un_tail;
  assign un_row_groups = u_wdec.u_unpack.un_row_groups;
  assign chk_live = u_wdec.u_unpack.chk_live;
  assign chk_pick = u_wdec.u_unpack.chk_pick;
  for (genvar g = 0; g < 2; g++) begin : g_chk
    assign chk_engine[g] = u_wdec.u_unpack.chk[g].engine;
    assign chk_group[g] = u_wdec.u_unpack.chk[g].group;
  end

  // Interface state of each engine
  fields_t [ENGINES-1:0][STEP_TAGS-1:0] fields;
  logic [ENGINES-1:0][STEP_TAGS-1:0] open;
  logic [ENGINES-1:0][STEP_TAGS-1:0] final_taken;
  logic [ENGINES-1:0][STEP_TAGS-1:0] row_open;
  row_meta_t [ENGINES-1:0][STEP_TAGS-1:0] next_meta;
  logic [ENGINES-1:0] last_open;
  logic [ENGINES-1:0][TAG_W-1:0] last_tag;
  logic [ENGINES-1:0][K_W-1:0] last_count;

  // Group queue of each engine
  item_t [ENGINES-1:0][ITEMS-1:0] item;
  logic [ENGINES-1:0] queue_ok;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    wgroup_t [QDEPTH-1:0] ram_word;

    assign fields[e] = g_rules[e].u_groups.fields;
    assign open[e] = g_rules[e].u_groups.open;
    assign final_taken[e] = g_rules[e].u_groups.final_taken;
    assign row_open[e] = g_rules[e].u_groups.row_open;
    assign next_meta[e] = g_rules[e].u_groups.next_meta;
    assign last_open[e] = g_rules[e].u_groups.last_open;
    assign last_tag[e] = g_rules[e].u_groups.last_tag;
    assign last_count[e] = g_rules[e].u_groups.last_count;

    for (genvar a = 0; a < QDEPTH / 2; a++) begin : g_word
      assign ram_word[2*a] = u_wdec.g_queue[e].u_group_queue.g_bank[0].u_ram.g_flops.mem[a];
      assign ram_word[2*a+1] = u_wdec.g_queue[e].u_group_queue.g_bank[1].u_ram.g_flops.mem[a];
    end

    always_comb begin
      for (int j = 0; j < 3; j++) begin
        item[e][j].valid = u_wdec.g_queue[e].u_group_queue.out_valid[j];
        item[e][j].index = u_wdec.g_queue[e].u_group_queue.out_index[j];
        item[e][j].group = u_wdec.g_queue[e].u_group_queue.out_group[j];
      end
      item[e][3].valid = u_wdec.g_queue[e].u_group_queue.read_pend;
      item[e][3].index = u_wdec.g_queue[e].u_group_queue.read_pend_index;
      item[e][3].group = u_wdec.g_queue[e].u_group_queue.bank_rdata[
          u_wdec.g_queue[e].u_group_queue.read_pend_bank];
      for (int i = 0; i < QDEPTH; i++) begin
        item[e][4+i].valid = i < 32'(u_wdec.g_queue[e].u_group_queue.stored_total);
        item[e][4+i].index = (i < 32'(u_wdec.g_queue[e].u_group_queue.stored[head])) ? head : !head;
        item[e][4+i].group = ram_word[QPTR_W'(u_wdec.g_queue[e].u_group_queue.rd_ptr + QPTR_W'(i))];
      end
      for (int g = 0; g < 2; g++) begin
        item[e][4+QDEPTH+g].valid = chk_live[g] && (chk_engine[g] == 1'(e)) && !drop[chk_pick];
        item[e][4+QDEPTH+g].index = chk_pick;
        item[e][4+QDEPTH+g].group = chk_group[g];
      end

      queue_ok[e] = (32'(u_wdec.g_queue[e].u_group_queue.stored[0]) +
          32'(u_wdec.g_queue[e].u_group_queue.stored[1]) <= QDEPTH)
          && (u_wdec.g_queue[e].u_group_queue.wr_ptr == u_wdec.g_queue[e].u_group_queue.rd_ptr +
          QPTR_W'(u_wdec.g_queue[e].u_group_queue.stored_total))
          && (!u_wdec.g_queue[e].u_group_queue.read_pend ||
          (u_wdec.g_queue[e].u_group_queue.read_pend_bank ==
          !u_wdec.g_queue[e].u_group_queue.rd_ptr[0]))
          && (!u_wdec.g_queue[e].u_group_queue.out_valid[1] ||
          u_wdec.g_queue[e].u_group_queue.out_valid[0])
          && (!u_wdec.g_queue[e].u_group_queue.out_valid[2] ||
          u_wdec.g_queue[e].u_group_queue.out_valid[1])
          && (32'(u_wdec.g_queue[e].u_group_queue.out_count) +
          32'(u_wdec.g_queue[e].u_group_queue.read_pend) <= 3);
    end
  end

  // Where an engine's stream of a step stands: the next row, whether it is open and
  // its groups so far, or past its final group
  typedef struct packed {
    logic final_done;
    row_meta_t meta;
    logic row_open;
    logic [K_W-1:0] count;
  } place_t;

  function automatic place_t at_first(input logic [TAG_W-1:0] tag, input fields_t f,
                                      input logic proj);
    place_t result;
    result = '0;
    if (proj ? has_proj(f) : !empty_of(f)) begin
      result.meta = first_row(tag, f, proj);
    end else begin
      result.final_done = 1'b1;
    end
    return result;
  endfunction

  // Where the unpacker stands for engine e on entry x
  function automatic place_t unpack_place(input logic [TAG_W-1:0] tag, input fields_t f,
                                          input int e);
    place_t result;
    logic [ROW_W-1:0] unit_count;
    result = '0;
    unit_count = un_matrix ? f.proj_rows : f.cells;
    if (un_state == 2'd1) begin
      result = at_first(tag, f, un_matrix);
    end else if (un_unit[0] == 1'(e)) begin
      result.meta.tag = tag;
      result.meta.kind = un_kind;
      result.meta.gate = un_gate;
      result.meta.index = (un_kind == RK_GATE) ? un_unit : un_row;
      result.meta.last = last_of(f, result.meta);
      result.row_open = un_in_row != '0;
      result.count = result.row_open ? un_in_row : '0;
    end else if ((ROW_W + 1)'(un_unit) + 1 < (ROW_W + 1)'(unit_count)) begin
      result.meta.tag = tag;
      result.meta.kind = un_kind;
      result.meta.gate = '0;
      result.meta.index = un_unit + 1'b1;
      result.meta.last = last_of(f, result.meta);
    end else if (!un_matrix) begin
      result = at_first(tag, f, 1'b1);
    end else begin
      result.final_done = 1'b1;
    end
    return result;
  endfunction

  logic [ENGINES-1:0][8:0] walk_ok;
  logic [ENGINES-1:0][ITEMS-1:0][3:0] item_ok;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      place_t [1:0] at;
      logic [1:0] seen;
      logic any_seen;
      logic newer_seen;
      walk_ok[e] = '1;
      walk_ok[e][0] = queue_ok[e];
      item_ok[e] = '1;
      for (int x = 0; x < 2; x++) begin
        at[x].final_done = final_taken[e][entry_tag[x]];
        at[x].meta = next_meta[e][entry_tag[x]];
        at[x].row_open = row_open[e][entry_tag[x]];
        at[x].count = last_count[e];
      end
      seen = '0;
      any_seen = 1'b0;
      newer_seen = 1'b0;
      for (int k = 0; k < ITEMS; k++) begin
        if (item[e][k].valid) begin
          logic x;
          logic [TAG_W-1:0] t;
          fields_t f;
          wgroup_t grp_k;
          logic [K_W-1:0] count;
          x = item[e][k].index;
          t = entry_tag[x];
          f = fields[e][t];
          grp_k = item[e][k].group;
          count = grp_k.sor ? K_W'(1) : at[x].count + 1'b1;
          item_ok[e][k][0] = valid[x] && open[e][t] && (grp_k.tag == t) &&
              (grp_k.row.tag == t) && row_ok(f, grp_k.row) &&
              (grp_k.phase == phase_of(grp_k.row));
          item_ok[e][k][1] = !at[x].final_done &&
              (grp_k.row == at[x].meta) && (grp_k.sor == !at[x].row_open) &&
              (count <= groups_of(f, grp_k.row)) && (grp_k.eor == (count == groups_of(f, grp_k.row)));
          if (!grp_k.sor && !seen[x]) begin
            item_ok[e][k][2] = !any_seen && last_open[e] && (last_tag[e] == t);
          end
          if (x != head) begin
            newer_seen = 1'b1;
            item_ok[e][k][3] = unpacked[head];
          end else begin
            item_ok[e][k][3] = !newer_seen;
          end
          if (grp_k.eor) begin
            at[x].row_open = 1'b0;
            if (final_of(f, grp_k.row)) begin
              at[x].final_done = 1'b1;
            end else begin
              at[x].meta = next_row(f, grp_k.row);
            end
          end else begin
            at[x].row_open = 1'b1;
          end
          at[x].count = count;
          seen[x] = 1'b1;
          any_seen = 1'b1;
        end
      end

      // What is left after the walk
      for (int x = 0; x < 2; x++) begin
        logic [TAG_W-1:0] t;
        fields_t f;
        place_t wanted;
        t = entry_tag[x];
        f = fields[e][t];
        if (valid[x] && !drop[x]) begin
          if (unpacked[x]) begin
            walk_ok[e][5] = walk_ok[e][5] && at[x].final_done;
          end else if ((un_state == 2'd0) || (un_index != 1'(x))) begin
            wanted = at_first(t, f, 1'b0);
            walk_ok[e][6] = walk_ok[e][6] && !seen[x] && (at[x].final_done == wanted.final_done) &&
                (wanted.final_done || ((at[x].meta == wanted.meta) && !at[x].row_open));
            if (last_open[e] && (last_tag[e] == t)) begin
              walk_ok[e][6] = 1'b0;
            end
          end else begin
            wanted = unpack_place(t, f, e);
            walk_ok[e][7] = walk_ok[e][7] && (at[x].final_done == wanted.final_done) &&
                (wanted.final_done || ((at[x].meta == wanted.meta) &&
                (at[x].row_open == wanted.row_open) &&
                (!wanted.row_open || (at[x].count == wanted.count))));
          end
          if (open[e][t] && row_open[e][t] && !seen[x]) begin
            walk_ok[e][8] = walk_ok[e][8] && last_open[e] && (last_tag[e] == t);
          end
          // A newer step's row is open only behind every group of the older one
          if ((x != head) && (row_open[e][t] || (last_open[e] && (last_tag[e] == t)))) begin
            walk_ok[e][8] = walk_ok[e][8] && !seen[head];
          end
        end
      end
    end
  end

  // Queue entries, their steps and the unpacker
  logic state_ok;

  always_comb begin
    state_ok = (un_state != 2'd3) && (valid[head] || !valid[!head]) &&
        !(valid[0] && valid[1] && (entry_tag[0] == entry_tag[1])) &&
        (!step.done_valid || (u_env.wdec_busy[step.done_tag] &&
        !(valid[0] && (entry_tag[0] == step.done_tag)) &&
        !(valid[1] && (entry_tag[1] == step.done_tag)))) &&
        (!chk_live[1] || chk_live[0]) && (!chk_live[0] || valid[chk_pick]);
    for (int x = 0; x < 2; x++) begin
      logic [TAG_W-1:0] t;
      t = entry_tag[x];
      state_ok = state_ok && (!failed[x] || (status[x] != ST_OK));
      if (valid[x]) begin
        state_ok = state_ok && u_env.wdec_busy[t];
        for (int e = 0; e < ENGINES; e++) begin
          state_ok = state_ok && fields_ok(fields[e][t]) && (fields[e][t].engine == ENGINE_W'(e)) &&
              (entry[x].ltype == fields[e][t].ltype) &&
              (entry[x].gate_groups == fields[e][t].gate_groups) &&
              ((entry[x].k_p >> LANE_W) == fields[e][t].proj_groups) &&
              (entry[x].gate_rows == fields[e][t].gate_rows) &&
              (ROW_W'(entry[x].proj) == fields[e][t].proj_rows) &&
              (32'(entry[x].proj) <= MAX_ROWS) &&
              (ROW_W'(entry[x].cells) == fields[e][t].cells) &&
              (32'(entry[x].cells) <= MAX_ROWS) &&
              (open[e][t] == !(killed[x] || final_taken[e][t])) &&
              (!open[e][t] || (row_ok(fields[e][t], next_meta[e][t]) &&
              (next_meta[e][t].tag == t))) &&
              (!finished[x] || drop[x] || final_taken[e][t]);
        end
        state_ok = state_ok && (!finished[x] || unpacked[x]);
      end
    end
    if (valid[!head] && unpacked[!head]) begin
      state_ok = state_ok && unpacked[head];
    end
    for (int e = 0; e < ENGINES; e++) begin
      for (int t = 0; t < STEP_TAGS; t++) begin
        state_ok = state_ok && (!final_taken[e][t] || (!open[e][t] && !row_open[e][t]));
      end
    end
    if (un_state != 2'd0) begin
      state_ok = state_ok && valid[un_index] && !unpacked[un_index] &&
          ((un_index == head) || unpacked[head]) &&
          (!un_matrix || (entry[un_index].ltype == LT_PLSTM));
    end
    if (chk_live[0] && (chk_pick != head)) begin
      state_ok = state_ok && unpacked[head];
    end
  end

  // Unpacker registers while a matrix runs
  logic run_ok;

  always_comb begin
    logic [ROW_W-1:0] unit_count;
    logic [ROW_W+1:0] unit_row;
    entry_t en;
    en = entry[un_index];
    unit_count = un_matrix ? ROW_W'(en.proj) : ROW_W'(en.cells);
    case (un_last_gate)
      2'd3: unit_row = (ROW_W + 2)'(un_unit) << 2;
      2'd2: unit_row = ((ROW_W + 2)'(un_unit) << 1) + (ROW_W + 2)'(un_unit);
      default: unit_row = (ROW_W + 2)'(un_unit);
    endcase
    run_ok = 1'b1;
    if (un_state == 2'd2) begin
      run_ok = (un_kind == (un_matrix ? RK_PROJ : ((en.ltype == LT_FC) ? RK_FC : RK_GATE))) &&
          (un_final_matrix == (un_matrix || (en.ltype != LT_PLSTM))) &&
          (un_row_groups == (un_matrix ? (en.k_p >> LANE_W) : en.gate_groups)) &&
          (un_in_row < un_row_groups) &&
          (un_last_gate == (un_matrix ? 2'd0 : last_gate_of(en.ltype))) &&
          (un_gate <= un_last_gate) &&
          (un_last_row == (un_matrix ? ROW_W'(en.proj) : en.gate_rows) - 1'b1) &&
          (un_row <= un_last_row) && (un_unit < unit_count) &&
          ((ROW_W + 2)'(un_row) == unit_row + (ROW_W + 2)'(un_gate)) &&
          (un_tail == ((unit_count > ROW_W'(2)) ? unit_count - ROW_W'(2) : '0));
    end
  end

  // The task of one part asserts that part and assumes the others only as they stood a
  // cycle earlier, which is what a single induction over all of them assumes too. If
  // some part first failed in cycle t, every other part held up to t - 1, so the failing
  // part's own task rules out t. PART_ALL asserts every part and assumes none. The rules task asserts the group rules and assumes the
  // parts in the same cycle, which is sound because the part tasks do not use the rules.
  // The delay register has no reset, so its first value is free and the assumption then
  // binds only the register.
  logic [PARTS-1:PART_WALK_0] held;
  logic [PARTS-1:PART_WALK_0] held_before;

  assign held[PART_WALK_0] = !rst_n || ((&walk_ok[0]) && (&item_ok[0]));
  assign held[PART_WALK_1] = !rst_n || ((&walk_ok[1]) && (&item_ok[1]));
  assign held[PART_STATE] = !rst_n || (state_ok && run_ok);

  always_ff @(posedge clk) begin
    held_before <= held;
  end

  always_comb begin
    for (int p = PART_WALK_0; p < PARTS; p++) begin
      if (PART == PART_RULES) begin
        assume (held[p]);
      end else if ((PART != PART_ALL) && (PART != p)) begin
        assume (held_before[p]);
      end
    end
  end

  // One assertion per invariant, which the solver takes better than their conjunction
  for (genvar e = 0; e < ENGINES; e++) begin : g_walk_check
    if ((PART == PART_ALL) || (PART == PART_WALK_0 + e)) begin : g_assert
      for (genvar b = 0; b < 9; b++) begin : g_bit
        always_comb begin
          if (rst_n) begin
            a_walk : assert (walk_ok[e][b]);
          end
        end
      end
      for (genvar k = 0; k < ITEMS; k++) begin : g_item
        for (genvar b = 0; b < 4; b++) begin : g_bit
          always_comb begin
            if (rst_n) begin
              a_item : assert (item_ok[e][k][b]);
            end
          end
        end
      end
    end
  end

  if ((PART == PART_ALL) || (PART == PART_STATE)) begin : g_state_check
    always_comb begin
      if (rst_n) begin
        a_state : assert (state_ok);
        a_run : assert (run_ok);
      end
    end
  end

endmodule
