// Decoder half of the row count proof: bnp_wdec alone, with free step commands, kills,
// DMA beats and MAC array ready, asserting the group stream rules and that a step
// reported OK has handed over its final group
module row_count_wdec_top
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
  import row_count_pkg::*;
(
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

    input logic grp_ready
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
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_wgrp_if grp ();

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

  assign grp.ready = grp_ready;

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

  row_count_groups #(
      .ASSUME_RULES(1'b0)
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

  // Step reported OK only after its final group
  always_comb begin
    if (rst_n && step.done_valid && (step.done_status == ST_OK)) begin
      a_done_final : assert (u_groups.final_taken[step.done_tag]);
    end
  end

  // The proof is not vacuous: a step is reported OK, and a projection row ends
  always_comb begin
    if (rst_n) begin
      c_done_ok : cover (step.done_valid && (step.done_status == ST_OK));
      c_proj_row : cover (grp.valid && grp.ready && (grp.group.phase == PH_PROJ) && grp.group.eor);
    end
  end

  // Auxiliary invariants of the induction

  // Decoder state
  logic [1:0] valid;
  logic [1:0][TAG_W-1:0] entry_tag;
  entry_t [1:0] entry;
  logic [1:0] drop;
  logic [1:0] unpacked;
  logic [1:0] killed;
  logic [1:0] failed;
  logic [1:0] finished;
  status_e [1:0] status;
  logic [1:0] un_state;
  logic un_index;
  logic un_matrix;
  row_kind_e un_kind;
  logic un_final_matrix;
  logic [ROW_W-1:0] un_row;
  logic [ROW_W-1:0] un_last_row;
  logic [1:0] un_gate;
  logic [1:0] un_last_gate;
  logic [ROW_W-1:0] un_cell;
  logic [K_W-1:0] un_in_row;
  logic [K_W-1:0] un_row_groups;
  logic chk_valid;
  logic chk_index;
  logic chk_final;
  wgroup_t chk_group;
  logic out_valid;
  logic out_index;
  logic out_final;
  wgroup_t out_group;

  assign valid = u_wdec.valid;
  assign entry_tag = u_wdec.entry_tag;
  assign entry = u_wdec.entry;
  assign drop = u_wdec.drop;
  assign unpacked = u_wdec.unpacked;
  assign killed = u_wdec.u_queue.killed;
  assign failed = u_wdec.u_queue.failed;
  assign finished = u_wdec.u_queue.finished;
  assign status = u_wdec.u_queue.status;
  assign un_state = u_wdec.u_unpack.un_state;
  assign un_index = u_wdec.u_unpack.un_index;
  assign un_matrix = u_wdec.u_unpack.un_matrix;
  assign un_kind = u_wdec.u_unpack.un_kind;
  assign un_final_matrix = u_wdec.u_unpack.un_final_matrix;
  assign un_row = u_wdec.u_unpack.un_row;
  assign un_last_row = u_wdec.u_unpack.un_last_row;
  assign un_gate = u_wdec.u_unpack.un_gate;
  assign un_last_gate = u_wdec.u_unpack.un_last_gate;
  assign un_cell = u_wdec.u_unpack.un_cell;
  assign un_in_row = u_wdec.u_unpack.un_in_row;
  assign un_row_groups = u_wdec.u_unpack.un_row_groups;
  assign chk_valid = u_wdec.u_unpack.chk_valid;
  assign chk_index = u_wdec.u_unpack.chk.index;
  assign chk_final = u_wdec.u_unpack.chk.final_group;
  assign chk_group = u_wdec.u_unpack.chk.group;
  assign out_valid = u_wdec.u_unpack.out_valid;
  assign out_index = u_wdec.u_unpack.out_index;
  assign out_final = u_wdec.u_unpack.out_final;
  assign out_group = u_wdec.u_unpack.out_group;

  // Interface state
  fields_t [STEP_TAGS-1:0] fields;
  logic [STEP_TAGS-1:0] open;
  logic [STEP_TAGS-1:0] final_taken;
  logic [STEP_TAGS-1:0] row_open;
  row_meta_t [STEP_TAGS-1:0] next_meta;
  logic last_open;
  logic [TAG_W-1:0] last_tag;
  logic [K_W-1:0] last_count;

  assign fields = u_groups.fields;
  assign open = u_groups.open;
  assign final_taken = u_groups.final_taken;
  assign row_open = u_groups.row_open;
  assign next_meta = u_groups.next_meta;
  assign last_open = u_groups.last_open;
  assign last_tag = u_groups.last_tag;
  assign last_count = u_groups.last_count;

  // Groups on their way out, oldest first: output register, check stage, next extraction
  typedef struct packed {
    logic valid;
    logic index;
    logic sor;
    logic eor;
    phase_e phase;
    row_meta_t meta;
    logic [TAG_W-1:0] tag;
    logic [K_W-1:0] count;
  } item_t;

  localparam int ITEMS = 3;

  item_t [ITEMS-1:0] item;
  row_meta_t un_meta;
  logic [K_W-1:0] out_count;
  logic [1:0] un_busy;
  logic [1:0] in_pipe;

  always_comb begin
    un_meta.tag = entry_tag[un_index];
    un_meta.kind = un_kind;
    un_meta.gate = un_gate;
    un_meta.index = (un_kind == RK_GATE) ? un_cell : un_row;
    un_meta.last = un_row == un_last_row;

    out_count = out_group.sor ? K_W'(1) : last_count + 1'b1;

    item[0] = '{
        valid: out_valid,
        index: out_index,
        sor: out_group.sor,
        eor: out_group.eor,
        phase: out_group.phase,
        meta: out_group.row,
        tag: out_group.tag,
        count: out_count
    };
    item[1] = '{
        valid: chk_valid && !drop[chk_index],
        index: chk_index,
        sor: chk_group.sor,
        eor: chk_group.eor,
        phase: chk_group.phase,
        meta: chk_group.row,
        tag: chk_group.tag,
        count:
        chk_group.sor
        ?
        K_W'(1)
        : (
        (out_valid && (out_index == chk_index)) ? out_count + 1'b1 : last_count + 1'b1
        )
    };
    if (un_state == 2'd1) begin
      item[2] = '{
          valid: !drop[un_index],
          index: un_index,
          sor: 1'b1,
          eor: 1'b0,
          phase: un_matrix ? PH_PROJ : PH_GATE,
          meta: first_row(entry_tag[un_index], fields[entry_tag[un_index]], un_matrix),
          tag: entry_tag[un_index],
          count: K_W'(1)
      };
      item[2].eor = groups_of(fields[entry_tag[un_index]], item[2].meta) == K_W'(1);
    end else begin
      item[2] = '{
          valid: (un_state == 2'd2) && !drop[un_index],
          index: un_index,
          sor: un_in_row == '0,
          eor: (un_in_row + 1'b1) == un_row_groups,
          phase: un_matrix ? PH_PROJ : PH_GATE,
          meta: un_meta,
          tag: entry_tag[un_index],
          count: un_in_row + 1'b1
      };
    end

    for (int e = 0; e < 2; e++) begin
      un_busy[e] = (un_state != 2'd0) && (un_index == 1'(e));
      in_pipe[e] = (out_valid && (out_index == 1'(e))) || (chk_valid && (chk_index == 1'(e)));
    end
  end

  // Queue entries and their steps
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < 2; e++) begin
        if (valid[e]) begin
          assert (u_env.wdec_busy[entry_tag[e]]);
          assert (fields_ok(fields[entry_tag[e]]));
          if (open[entry_tag[e]]) begin
            assert (row_ok(fields[entry_tag[e]], next_meta[entry_tag[e]]) &&
                    (next_meta[entry_tag[e]].tag == entry_tag[e]));
          end
          assert ((entry[e].ltype == fields[entry_tag[e]].ltype) &&
              (entry[e].gate_groups == fields[entry_tag[e]].gate_groups) &&
              ((entry[e].k_p >> LANE_W) == fields[entry_tag[e]].proj_groups) &&
              (entry[e].gate_rows == fields[entry_tag[e]].gate_rows) &&
              (ROW_W'(entry[e].proj) == fields[entry_tag[e]].proj_rows) &&
              (ROW_W'(entry[e].cells) == fields[entry_tag[e]].cells));
          assert (open[entry_tag[e]] == !(killed[e] || final_taken[entry_tag[e]]));
          assert (final_taken[entry_tag[e]] == finished[e]);
          if (!unpacked[e] && !un_busy[e]) begin
            assert (!row_open[entry_tag[e]] && !in_pipe[e] &&
                    (next_meta[entry_tag[e]] == first_row(entry_tag[e], fields[entry_tag[e]], 1'b0))
                    && !(last_open && (last_tag == entry_tag[e])));
          end
          if (finished[e]) begin
            assert (unpacked[e] && !in_pipe[e]);
          end
          if (unpacked[e] && !drop[e] && !in_pipe[e]) begin
            assert (final_taken[entry_tag[e]]);
          end
        end
        assert (!failed[e] || (status[e] != ST_OK));
      end
      assert (!(valid[0] && valid[1] && (entry_tag[0] == entry_tag[1])));
      assert (!step.done_valid || (u_env.wdec_busy[step.done_tag] &&
          !(valid[0] && (entry_tag[0] == step.done_tag)) &&
          !(valid[1] && (entry_tag[1] == step.done_tag))));
      for (int t = 0; t < STEP_TAGS; t++) begin
        assert (!final_taken[t] || (!open[t] && !row_open[t]));
      end
      assert (!out_valid || valid[out_index]);
      assert (!chk_valid || valid[chk_index]);
    end
  end

  // Unpacker registers
  always_comb begin
    if (rst_n && (un_state != 2'd0)) begin
      assert (valid[un_index] && !unpacked[un_index]);
      assert (!un_matrix || (fields[un_meta.tag].ltype == LT_PLSTM));
    end
    if (rst_n) begin
      assert (un_state != 2'd3);
    end
    if (rst_n && (un_state == 2'd2)) begin
      a_un_kind :
      assert (un_kind == (un_matrix ? RK_PROJ :
          ((fields[un_meta.tag].ltype == LT_FC) ? RK_FC : RK_GATE)));
      a_un_final :
      assert (un_final_matrix == (un_matrix || (fields[un_meta.tag].ltype != LT_PLSTM)));
      a_un_groups :
      assert (un_row_groups == (un_matrix ? fields[un_meta.tag].proj_groups :
          fields[un_meta.tag].gate_groups));
      a_un_in_row : assert (un_in_row < un_row_groups);
      a_un_last_gate :
      assert (un_last_gate == (un_matrix ? 2'd0 : last_gate_of(fields[un_meta.tag].ltype)));
      a_un_gate : assert (un_gate <= un_last_gate);
      a_un_last_row :
      assert (un_last_row == (un_matrix ? fields[un_meta.tag].proj_rows :
          fields[un_meta.tag].gate_rows) - 1'b1);
      a_un_row : assert (un_row <= un_last_row);
      a_un_count :
      assert (un_row == ((un_last_gate == 2'd3) ? {un_cell[ROW_W-3:0], 2'b00} :
          ((un_last_gate == 2'd2) ? (un_cell + {un_cell[ROW_W-2:0], 1'b0}) : un_cell)) +
          ROW_W'(un_gate));
    end
    if (rst_n && out_valid) begin
      a_out_final :
      assert (out_final == (out_group.eor && final_of(fields[out_group.tag], out_group.row)));
    end
    if (rst_n && chk_valid && !drop[chk_index]) begin
      a_chk_final :
      assert (chk_final == (chk_group.eor && final_of(fields[chk_group.tag], chk_group.row)));
    end
  end

  // Each group on its way continues the one before it, or its step's place at the
  // interface when nothing of its step is ahead of it
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < ITEMS; k++) begin
        if (item[k].valid) begin
          logic found;
          item_t ahead;
          logic [TAG_W-1:0] t;
          t = entry_tag[item[k].index];
          found = 1'b0;
          ahead = '0;
          for (int j = 0; j < k; j++) begin
            if (item[j].valid) begin
              found = 1'b1;
              ahead = item[j];
            end
          end

          assert (valid[item[k].index] && (item[k].tag == t) && (item[k].meta.tag == t));
          assert (open[t]);
          assert (row_ok(fields[t], item[k].meta));
          assert (item[k].phase == phase_of(item[k].meta));
          assert ((item[k].count != '0) && (item[k].count <= groups_of(fields[t], item[k].meta)));
          assert (item[k].sor == (item[k].count == K_W'(1)));
          assert (item[k].eor == (item[k].count == groups_of(fields[t], item[k].meta)));
          if (found && (ahead.index == item[k].index)) begin
            if (ahead.eor) begin
              assert (item[k].sor && !final_of(fields[t], ahead.meta) &&
                      (item[k].meta == next_row(fields[t], ahead.meta)));
            end else begin
              assert (!item[k].sor && (item[k].meta == ahead.meta) &&
                  (item[k].count == ahead.count + 1'b1));
            end
          end else begin
            assert ((item[k].meta == next_meta[t]) && (item[k].sor == !row_open[t]));
            if (!item[k].sor) begin
              assert (!found && last_open && (last_tag == t) &&
                  (item[k].count == last_count + 1'b1));
            end
          end
        end
      end

      // One entry at a time
      if (item[0].valid && item[1].valid && item[2].valid) begin
        assert ((item[0].index == item[1].index) || (item[1].index == item[2].index));
      end

      // The newest group of an entry fully unpacked is its final one
      for (int e = 0; e < 2; e++) begin
        if (valid[e] && unpacked[e] && !drop[e]) begin
          logic  found;
          item_t newest;
          found  = 1'b0;
          newest = '0;
          for (int k = 0; k < ITEMS; k++) begin
            if (item[k].valid && (item[k].index == 1'(e))) begin
              found  = 1'b1;
              newest = item[k];
            end
          end
          if (found) begin
            assert (newest.eor && final_of(fields[entry_tag[e]], newest.meta));
          end
        end
      end
    end
  end

endmodule
