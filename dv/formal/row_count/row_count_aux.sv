// Auxiliary invariants for the row count proof. Every group and row in flight, from the
// unpacker's next group back to the MAC array's hold register, carries the count of
// groups its row has been given so far. Taken oldest first, the live items of one step
// form the step's remaining row sequence: each is the next group of its row or the
// first group of the next row, and the oldest is the next row the array will send.
module row_count_aux
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
#(
    parameter int SKID_ROWS = 8,
    parameter int PIPE_STAGES = 5,
    localparam int SLOTS = SKID_ROWS + PIPE_STAGES + 11,
    localparam int SKID_PTR_W = $clog2(SKID_ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic cmd_valid,
    input logic [TAG_W-1:0] cmd_tag,
    input logic kill_valid,
    input logic [TAG_W-1:0] kill_tag,

    // Step fields by tag, expected next row, runs
    input layer_type_e [STEP_TAGS-1:0]            ltype,
    input logic        [STEP_TAGS-1:0][  K_W-1:0] gate_groups,
    input logic        [STEP_TAGS-1:0][  K_W-1:0] proj_groups,
    input logic        [STEP_TAGS-1:0][ROW_W-1:0] gate_rows,
    input logic        [STEP_TAGS-1:0][ROW_W-1:0] proj_rows,
    input logic        [STEP_TAGS-1:0][ROW_W-1:0] cells,
    input logic        [STEP_TAGS-1:0]            out_proj,
    input logic        [STEP_TAGS-1:0][      1:0] out_gate,
    input logic        [STEP_TAGS-1:0][ROW_W-1:0] out_index,
    input logic        [STEP_TAGS-1:0]            out_done,
    input logic        [STEP_TAGS-1:0]            in_final,
    input logic                                   in_valid,
    input logic                                   in_open,
    input logic        [    TAG_W-1:0]            in_tag,
    input phase_e                                 in_phase,
    input row_meta_t                              in_meta,
    input logic        [      K_W-1:0]            in_count,
    input logic                                   acc_open,
    input logic        [    TAG_W-1:0]            run_tag,
    input row_meta_t                              run_meta,
    input logic        [      K_W-1:0]            acc_count,
    input logic        [STEP_TAGS-1:0]            wdec_busy,
    input logic        [STEP_TAGS-1:0]            mac_busy,

    // Weight decoder queue and unpacker
    input logic   [1:0]            wdec_valid,
    input logic   [1:0][TAG_W-1:0] wdec_tag,
    input entry_t [1:0]            wdec_entry,
    input logic   [1:0]            wdec_drop,
    input logic   [1:0]            wdec_finished,
    input logic   [1:0]            wdec_unpacked,
    input logic   [1:0]            wdec_failed,
    input status_e [1:0]           wdec_status,
    input logic   [1:0]            mac_failed,
    input logic   [1:0]            wdec_killed,
    input logic   [1:0]            mac_killed,
    input logic   [1:0]            un_state,
    input logic                    un_index,
    input logic                    un_matrix,
    input row_kind_e               un_kind,
    input logic                    un_final_matrix,
    input logic   [ROW_W-1:0]      un_row,
    input logic   [ROW_W-1:0]      un_last_row,
    input logic   [1:0]            un_gate,
    input logic   [1:0]            un_last_gate,
    input logic   [ROW_W-1:0]      un_cell,
    input logic   [K_W-1:0]        un_in_row,
    input logic   [K_W-1:0]        un_row_groups,
    input logic                    extract,
    input logic                    chk_free,
    input logic                    chk_valid,
    input wgroup_t                 chk_group,
    input logic                    chk_index,
    input logic                    chk_final,
    input logic                    out_load,
    input logic                    out_valid,
    input wgroup_t                 out_group,
    input logic                    out_index_entry,
    input logic                    out_final,

    // MAC array
    input logic      [1:0]                   mac_valid,
    input logic      [1:0][TAG_W-1:0]        mac_tag,
    input logic      [1:0]                   mac_dead,
    input logic      [1:0]                   mac_plstm,
    input logic      [1:0]                   mac_finished,
    input logic      [1:0]                   mac_finish,
    input logic                              grp_take,
    input logic                              spare_valid,
    input wgroup_t                           spare,
    input logic                              s0_valid,
    input logic                              s0_take,
    input wgroup_t                           s0,
    input logic      [PIPE_STAGES-1:0]       stage_valid,
    input logic      [PIPE_STAGES-1:0][TAG_W-1:0] stage_tag,
    input logic      [PIPE_STAGES-1:0]       stage_sor,
    input logic      [PIPE_STAGES-1:0]       stage_eor,
    input row_meta_t [PIPE_STAGES-1:0]       stage_meta,
    input logic                              bias_valid,
    input row_meta_t                         bias_meta,
    input logic                              hold_valid,
    input row_meta_t                         hold_meta,
    input logic      [SKID_ROWS-1:0]         skid_valid,
    input row_meta_t [SKID_ROWS-1:0]         skid_meta,
    input logic      [SKID_PTR_W-1:0]        skid_rd,
    input logic      [SKID_PTR_W-1:0]        skid_wr,
    input logic      [SKID_PTR_W:0]          skid_count,
    input logic      [SKID_PTR_W+1:0]        owed
);

  typedef struct packed {
    logic valid;
    logic row;
    logic sor;
    logic eor;
    phase_e phase;
    row_meta_t meta;
    logic [K_W-1:0] given;
  } slot_t;

  // Steps whose group stream the decoder cut short, by a kill or its own error
  logic [STEP_TAGS-1:0] cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (wdec_valid[e] && wdec_drop[e]) begin
          cut[wdec_tag[e]] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        cut[cmd_tag] <= 1'b0;
      end
    end
  end

  // A kill of the step of the last group taken since it was taken
  logic in_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_killed <= 1'b0;
    end else if (grp_take) begin
      in_killed <= kill_valid && (kill_tag == out_group.tag);
    end else if (kill_valid && (kill_tag == in_tag)) begin
      in_killed <= 1'b1;
    end
  end

  // Given counts carried with each group
  logic [K_W-1:0] chk_given;
  logic [K_W-1:0] out_given;
  logic [K_W-1:0] spare_given;
  logic [K_W-1:0] s0_given;
  logic [PIPE_STAGES-1:0][K_W-1:0] stage_given;

  always_ff @(posedge clk) begin
    if (chk_free && extract) begin
      chk_given <= un_in_row + 1'b1;
    end
    if (out_load) begin
      out_given <= chk_given;
    end
    if (s0_take) begin
      s0_given <= spare_valid ? spare_given : out_given;
    end
    if (!s0_take && !spare_valid && out_valid) begin
      spare_given <= out_given;
    end
    stage_given <= {stage_given[PIPE_STAGES-2:0], s0_given};
  end

  function automatic logic [1:0] last_gate_of(input layer_type_e lt);
    case (lt)
      LT_LSTM, LT_PLSTM: return 2'd3;
      LT_GRU: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [K_W-1:0] groups_of(input row_meta_t meta);
    return (meta.kind == RK_PROJ) ? proj_groups[meta.tag] : gate_groups[meta.tag];
  endfunction

  // A row's metadata is one the step can have
  function automatic logic meta_ok(input row_meta_t meta);
    logic [TAG_W-1:0] t;
    t = meta.tag;
    case (meta.kind)
      RK_GATE:
      return (ltype[t] != LT_FC) && (meta.gate <= last_gate_of(ltype[t])) &&
          (meta.index < cells[t]) &&
          (meta.last == ((meta.index == cells[t] - 1'b1) && (meta.gate == last_gate_of(ltype[t]))));
      RK_FC:
      return (ltype[t] == LT_FC) && (meta.gate == '0) && (meta.index < gate_rows[t]) &&
          (meta.last == (meta.index == gate_rows[t] - 1'b1));
      RK_PROJ:
      return (ltype[t] == LT_PLSTM) && (meta.gate == '0) && (meta.index < proj_rows[t]) &&
          (meta.last == (meta.index == proj_rows[t] - 1'b1));
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic final_row(input row_meta_t meta);
    return meta.last && ((meta.kind == RK_PROJ) || (ltype[meta.tag] != LT_PLSTM));
  endfunction

  // The row after a row of the same step
  function automatic row_meta_t next_row(input row_meta_t meta);
    row_meta_t result;
    result = meta;
    if (meta.last) begin
      result.kind  = RK_PROJ;
      result.gate  = '0;
      result.index = '0;
    end else if ((meta.kind == RK_GATE) && (meta.gate != last_gate_of(ltype[meta.tag]))) begin
      result.gate = meta.gate + 1'b1;
    end else begin
      result.gate  = '0;
      result.index = meta.index + 1'b1;
    end
    result.last = meta_last(result);
    return result;
  endfunction

  function automatic logic meta_last(input row_meta_t meta);
    logic [TAG_W-1:0] t;
    t = meta.tag;
    case (meta.kind)
      RK_GATE:
      return (meta.index == cells[t] - 1'b1) && (meta.gate == last_gate_of(ltype[t]));
      RK_FC: return meta.index == gate_rows[t] - 1'b1;
      default: return meta.index == proj_rows[t] - 1'b1;
    endcase
  endfunction

  function automatic row_meta_t first_row(input logic [TAG_W-1:0] t, input logic proj);
    row_meta_t result;
    result.tag = t;
    result.gate = '0;
    result.index = '0;
    result.kind = proj ? RK_PROJ : ((ltype[t] == LT_FC) ? RK_FC : RK_GATE);
    result.last = meta_last(result);
    return result;
  endfunction

  function automatic row_meta_t expected(input logic [TAG_W-1:0] t);
    row_meta_t result;
    result.tag = t;
    result.gate = out_gate[t];
    result.index = out_index[t];
    result.kind = out_proj[t] ? RK_PROJ : ((ltype[t] == LT_FC) ? RK_FC : RK_GATE);
    result.last = meta_last(result);
    return result;
  endfunction

  function automatic logic mac_tag_dead(input logic [TAG_W-1:0] t);
    return (mac_valid[0] && mac_dead[0] && (mac_tag[0] == t)) ||
        (mac_valid[1] && mac_dead[1] && (mac_tag[1] == t));
  endfunction

  function automatic logic mac_tag_held(input logic [TAG_W-1:0] t);
    return (mac_valid[0] && (mac_tag[0] == t)) || (mac_valid[1] && (mac_tag[1] == t));
  endfunction

  // Items in flight, oldest first
  slot_t [SLOTS-1:0] slot;
  row_meta_t un_meta;
  logic un_live;
  logic chk_live;

  assign un_live = (un_state == 2'd2) && !wdec_drop[un_index];
  assign chk_live = chk_valid && !wdec_drop[chk_index];

  always_comb begin
    un_meta.tag = wdec_tag[un_index];
    un_meta.kind = un_kind;
    un_meta.gate = un_gate;
    un_meta.index = (un_kind == RK_GATE) ? un_cell : un_row;
    un_meta.last = un_row == un_last_row;

    slot = '0;
    slot[0] = '{valid: hold_valid, row: 1'b1, sor: 1'b0, eor: 1'b1, phase: PH_GATE,
                meta: hold_meta, given: groups_of(hold_meta)};
    for (int k = 0; k < SKID_ROWS; k++) begin
      logic [SKID_PTR_W-1:0] p;
      p = skid_rd + SKID_PTR_W'(k);
      slot[1+k] = '{valid: (k < 32'(skid_count)), row: 1'b1, sor: 1'b0, eor: 1'b1,
                    phase: PH_GATE, meta: skid_meta[p], given: groups_of(skid_meta[p])};
    end
    slot[SKID_ROWS+1] = '{valid: bias_valid, row: 1'b1, sor: 1'b0, eor: 1'b1, phase: PH_GATE,
                          meta: bias_meta, given: groups_of(bias_meta)};
    slot[SKID_ROWS+2] = '{valid: acc_open, row: 1'b0, sor: acc_count == K_W'(1), eor: 1'b0,
                          phase: PH_GATE, meta: run_meta, given: acc_count};
    for (int i = 0; i < PIPE_STAGES; i++) begin
      slot[SKID_ROWS+3+i] = '{valid: stage_valid[PIPE_STAGES-1-i], row: 1'b0,
                              sor: stage_sor[PIPE_STAGES-1-i], eor: stage_eor[PIPE_STAGES-1-i],
                              phase: PH_GATE, meta: stage_meta[PIPE_STAGES-1-i],
                              given: stage_given[PIPE_STAGES-1-i]};
    end
    slot[SKID_ROWS+PIPE_STAGES+3] = '{valid: s0_valid, row: 1'b0, sor: s0.sor, eor: s0.eor,
                                      phase: s0.phase, meta: s0.row, given: s0_given};
    slot[SKID_ROWS+PIPE_STAGES+4] = '{valid: spare_valid, row: 1'b0, sor: spare.sor,
                                      eor: spare.eor, phase: spare.phase, meta: spare.row,
                                      given: spare_given};
    slot[SKID_ROWS+PIPE_STAGES+5] = '{valid: out_valid, row: 1'b0, sor: out_group.sor,
                                      eor: out_group.eor, phase: out_group.phase,
                                      meta: out_group.row, given: out_given};
    slot[SKID_ROWS+PIPE_STAGES+6] = '{valid: chk_live, row: 1'b0, sor: chk_group.sor,
                                      eor: chk_group.eor, phase: chk_group.phase,
                                      meta: chk_group.row, given: chk_given};
    slot[SKID_ROWS+PIPE_STAGES+7] = '{valid: un_live, row: 1'b0, sor: un_in_row == '0,
                                      eor: un_in_row + 1'b1 == un_row_groups,
                                      phase: un_matrix ? PH_PROJ : PH_GATE, meta: un_meta,
                                      given: un_in_row + 1'b1};
    // The first row of a step set up for unpacking, and of each step still waiting
    slot[SKID_ROWS+PIPE_STAGES+8] = '{valid: (un_state == 2'd1) && !wdec_drop[un_index],
                                      row: 1'b0, sor: 1'b1, eor: 1'b0,
                                      phase: un_matrix ? PH_PROJ : PH_GATE,
                                      meta: first_row(wdec_tag[un_index], un_matrix),
                                      given: K_W'(1)};
    for (int e = 0; e < 2; e++) begin
      slot[SKID_ROWS+PIPE_STAGES+9+e] = '{valid: wdec_valid[e] && !wdec_unpacked[e] &&
                                              !wdec_drop[e] &&
                                              ((un_state == 2'd0) || (un_index != 1'(e))),
                                          row: 1'b0, sor: 1'b1, eor: 1'b0, phase: PH_GATE,
                                          meta: first_row(wdec_tag[e], 1'b0),
                                          given: K_W'(1)};
    end
    // The setup and waiting items stand for a row that has not started
    for (int k = SKID_ROWS + PIPE_STAGES + 8; k < SLOTS; k++) begin
      slot[k].eor = slot[k].given == groups_of(slot[k].meta);
    end
    // Row items and stage items have no phase field of their own
    for (int k = 0; k < SKID_ROWS + PIPE_STAGES + 3; k++) begin
      slot[k].phase = (slot[k].meta.kind == RK_PROJ) ? PH_PROJ : PH_GATE;
    end
  end

  // Queues and tables
  always_comb begin
    if (live) begin
      for (int e = 0; e < 2; e++) begin
        if (wdec_valid[e]) begin
          assert (wdec_busy[wdec_tag[e]]);
          assert ((wdec_entry[e].ltype == ltype[wdec_tag[e]]) &&
              (wdec_entry[e].gate_groups == gate_groups[wdec_tag[e]]) &&
              ((wdec_entry[e].k_p >> LANE_W) == proj_groups[wdec_tag[e]]) &&
              (wdec_entry[e].gate_rows == gate_rows[wdec_tag[e]]) &&
              (ROW_W'(wdec_entry[e].proj) == proj_rows[wdec_tag[e]]) &&
              (ROW_W'(wdec_entry[e].cells) == cells[wdec_tag[e]]));
          if (wdec_finished[e]) begin
            assert (wdec_unpacked[e] && !(out_valid && (out_index_entry == 1'(e))) &&
                !(chk_valid && (chk_index == 1'(e))) && ((un_state == 2'd0) || (un_index != 1'(e))));
          end
          if (wdec_finished[e] && !wdec_drop[e]) begin
            assert (in_final[wdec_tag[e]]);
          end
        end
        if (mac_valid[e]) begin
          assert (mac_busy[mac_tag[e]]);
          assert (mac_plstm[e] == (ltype[mac_tag[e]] == LT_PLSTM));
          if ((mac_finished[e] || mac_finish[e]) && !mac_dead[e]) begin
            assert (out_done[mac_tag[e]]);
          end
        end
      end
      for (int e = 0; e < 2; e++) begin
        assert (!wdec_failed[e] || (wdec_status[e] != ST_OK));
        assert (!mac_failed[e]);
      end
      // Both units take the same kills
      for (int e = 0; e < 2; e++) begin
        for (int m = 0; m < 2; m++) begin
          if (wdec_valid[e] && mac_valid[m] && (wdec_tag[e] == mac_tag[m])) begin
            assert (wdec_killed[e] == mac_killed[m]);
          end
        end
      end
      for (int e = 0; e < 2; e++) begin
        assert (!wdec_valid[e] || wdec_killed[e] || wdec_finished[e] || mac_tag_held(wdec_tag[e]));
      end
      for (int e = 0; e < 2; e++) begin
        assert (!wdec_valid[e] || wdec_drop[e] || !cut[wdec_tag[e]]);
      end
      a_out_cut : assert (!out_valid || !cut[out_group.tag]);
      a_out_live : assert (!out_valid || !wdec_killed[out_index_entry]);
      a_wdec_tags : assert (!(wdec_valid[0] && wdec_valid[1] && (wdec_tag[0] == wdec_tag[1])));
      a_mac_tags : assert (!(mac_valid[0] && mac_valid[1] && (mac_tag[0] == mac_tag[1])));
    end
  end

  // Unpacker
  always_comb begin
    if (live && (un_state != 2'd0)) begin
      a_un_entry : assert (wdec_valid[un_index] && !wdec_unpacked[un_index]);
      a_un_proj : assert (!un_matrix || (ltype[wdec_tag[un_index]] == LT_PLSTM));
    end
    if (live && (un_state == 2'd2)) begin
      a_un_kind : assert (un_kind == (un_matrix ? RK_PROJ :
          ((ltype[un_meta.tag] == LT_FC) ? RK_FC : RK_GATE)));
      a_un_matrix : assert (!un_matrix || (ltype[un_meta.tag] == LT_PLSTM));
      a_un_final : assert (un_final_matrix == (un_matrix || (ltype[un_meta.tag] != LT_PLSTM)));
      a_un_groups : assert (un_row_groups == (un_matrix ? proj_groups[un_meta.tag] :
          gate_groups[un_meta.tag]));
      a_un_in_row : assert (un_in_row < un_row_groups);
      a_un_last_gate : assert (un_last_gate == (un_matrix ? 2'd0 : last_gate_of(ltype[un_meta.tag])));
      a_un_gate : assert (un_gate <= un_last_gate);
      a_un_last_row : assert (un_last_row == (un_matrix ? proj_rows[un_meta.tag] :
          gate_rows[un_meta.tag]) - 1'b1);
      a_un_row : assert (un_row <= un_last_row);
      a_un_count : assert (un_row == ((un_last_gate == 2'd3) ? {un_cell[ROW_W-3:0], 2'b00} :
          ((un_last_gate == 2'd2) ? (un_cell + {un_cell[ROW_W-2:0], 1'b0}) : un_cell)) +
          ROW_W'(un_gate));
    end
    if (live && out_valid) begin
      a_out_entry : assert (wdec_valid[out_index_entry] && (out_group.tag == wdec_tag[out_index_entry]));
      a_out_final : assert (out_final == (out_group.eor && final_row(out_group.row)));
    end
    if (live && chk_valid) begin
      a_chk_entry : assert (wdec_valid[chk_index] && (chk_group.tag == wdec_tag[chk_index]));
      a_chk_final : assert (chk_final == (chk_group.eor && final_row(chk_group.row)));
    end
  end

  // Every item is a group or row its step can have
  always_comb begin
    if (live) begin
      a_out_tag : assert (!out_valid || (out_group.tag == out_group.row.tag));
      a_chk_tag : assert (!chk_valid || (chk_group.tag == chk_group.row.tag));
      a_spare_tag : assert (!spare_valid || (spare.tag == spare.row.tag));
      a_s0_tag : assert (!s0_valid || (s0.tag == s0.row.tag));
      for (int i = 0; i < PIPE_STAGES; i++) begin
        assert (!stage_valid[i] || (stage_tag[i] == stage_meta[i].tag));
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (slot[k].valid) begin
          // the run in the accumulators outlives a killed step, until its tag is reused
          assert (mac_tag_held(slot[k].meta.tag) || (k == SKID_ROWS + 2) ||
              (k >= SKID_ROWS + PIPE_STAGES + 5));
          assert (meta_ok(slot[k].meta));
          assert (slot[k].phase == ((slot[k].meta.kind == RK_PROJ) ? PH_PROJ : PH_GATE));
          assert ((slot[k].given != '0) && (slot[k].given <= groups_of(slot[k].meta)));
          assert (slot[k].row || (slot[k].sor == (slot[k].given == K_W'(1))));
          assert (slot[k].eor == (slot[k].given == groups_of(slot[k].meta)));
        end
      end
    end
  end

  // Live items of a step, oldest first, continue its row sequence. Of a killed step
  // only the groups that still reach the accumulators do, as one unbroken run.
  always_comb begin
    if (live) begin
      for (int t = 0; t < STEP_TAGS; t++) begin
        logic seen;
        logic dead;
        slot_t last_item;
        seen = 1'b0;
        dead = mac_tag_dead(TAG_W'(t));
        last_item = '0;
        if (mac_tag_held(TAG_W'(t))) begin
          for (int k = 0; k < SLOTS; k++) begin
            if (slot[k].valid && (slot[k].meta.tag == TAG_W'(t)) &&
                (!dead || ((k >= SKID_ROWS + 2) && (k < SKID_ROWS + PIPE_STAGES + 3)))) begin
              if (!seen) begin
                assert (dead || (!out_done[t] && (slot[k].meta == expected(TAG_W'(t))) &&
                    (slot[k].row || slot[k].sor || (k == SKID_ROWS + 2))));
              end else if (last_item.eor) begin
                assert (!final_row(last_item.meta) &&
                    (slot[k].meta == next_row(last_item.meta)) &&
                    (slot[k].row || (slot[k].given == K_W'(1)) || (k == SKID_ROWS + 2)));
              end else begin
                assert ((slot[k].meta == last_item.meta) &&
                    (slot[k].given == last_item.given + 1'b1));
              end
              seen = 1'b1;
              last_item = slot[k];
            end
          end
        end
      end
    end
  end

  // Steps never interleave: once an item of a later step is seen, oldest first, no item
  // of an earlier one follows
  always_comb begin
    if (live) begin
      logic [STEP_TAGS-1:0] left;
      logic seen;
      logic [TAG_W-1:0] current;
      left = '0;
      seen = 1'b0;
      current = '0;
      for (int k = 0; k < SLOTS; k++) begin
        if (slot[k].valid) begin
          if (seen && (slot[k].meta.tag != current)) begin
            left[current] = 1'b1;
          end
          assert (!left[slot[k].meta.tag]);
          seen = 1'b1;
          current = slot[k].meta.tag;
        end
      end
    end
  end

  // Groups reach the accumulators as one row at a time, whatever their step, and the
  // newest group inside the array is the last one taken
  always_comb begin
    if (live) begin
      logic seen;
      slot_t last_item;
      seen = 1'b0;
      last_item = '0;
      for (int k = SKID_ROWS + 2; k <= SKID_ROWS + PIPE_STAGES + 4; k++) begin
        if (slot[k].valid && ((k < SKID_ROWS + PIPE_STAGES + 3) ||
                              !mac_tag_dead(slot[k].meta.tag))) begin
          if (!slot[k].sor && (k != SKID_ROWS + 2)) begin
            assert (seen && !last_item.eor && (slot[k].meta == last_item.meta) &&
                (slot[k].given == last_item.given + 1'b1));
          end else if (seen && !last_item.eor) begin
            // only a step that was cut short leaves a row unfinished
            assert (mac_tag_dead(last_item.meta.tag) || cut[last_item.meta.tag] ||
                (wdec_valid[0] && wdec_drop[0] && (wdec_tag[0] == last_item.meta.tag)) ||
                (wdec_valid[1] && wdec_drop[1] && (wdec_tag[1] == last_item.meta.tag)));
          end
          seen = 1'b1;
          last_item = slot[k];
        end
      end
      a_in_valid : assert (in_valid || !in_open);
      if (in_valid && !in_killed) begin
        a_in_alive : assert (!mac_tag_dead(in_tag));
        // the step of the last group taken has left the array only with everything before it
        a_in_gone : assert (mac_tag_held(in_tag) || (!seen && !in_open));
        if (in_open) begin
          a_in_inside : assert (seen);
        end
        if (seen) begin
          a_in_newest : assert ((last_item.meta == in_meta) && (last_item.given == in_count) &&
              (last_item.eor == !in_open));
        end
      end
    end
  end

  // The last group taken is the newest one on the array side
  always_comb begin
    if (live) begin
      if (in_open && in_valid && !in_killed && ((out_valid && out_group.sor) ||
                      (!out_valid && chk_live && chk_group.sor) ||
                      (!out_valid && !chk_live && un_live && (un_in_row == '0)))) begin
        a_in_cut : assert (mac_tag_dead(in_tag) || cut[in_tag] ||
            (wdec_valid[0] && wdec_drop[0] && (wdec_tag[0] == in_tag)) ||
            (wdec_valid[1] && wdec_drop[1] && (wdec_tag[1] == in_tag)));
      end
      if (out_valid && !out_group.sor) begin
        a_in_out : assert (in_open && (in_tag == out_group.tag) && (in_meta == out_group.row) &&
            (in_phase == out_group.phase) && (in_count + 1'b1 == out_given));
      end
      if (!out_valid && chk_live && !chk_group.sor) begin
        a_in_chk : assert (in_open && (in_tag == chk_group.tag) && (in_meta == chk_group.row) &&
            (in_phase == chk_group.phase) && (in_count + 1'b1 == chk_given));
      end
      if (!out_valid && !chk_live && un_live && (un_in_row != '0)) begin
        a_in_un : assert (in_open && (in_tag == un_meta.tag) && (in_meta == un_meta) &&
            (in_count == un_in_row));
      end
      a_in_meta_tag : assert (!in_valid || (in_meta.tag == in_tag));
      a_run_meta_tag : assert (!acc_open || (run_meta.tag == run_tag));
      if (in_open) begin
        a_in_given : assert ((in_count != '0) && (in_count < groups_of(in_meta)));
      end
    end
  end

  // Skid rows, and a row credit for every row past its last read
  always_comb begin
    if (live) begin
      a_owed : assert (32'(owed) == 32'($countones(stage_valid & stage_eor)) + 32'(bias_valid) +
          32'(skid_count) + 32'(hold_valid));
      a_owed_max : assert (32'(owed) <= SKID_ROWS + 1);
      a_skid_count : assert (32'(skid_count) <= SKID_ROWS);
      a_skid_ptr : assert (skid_wr == skid_rd + SKID_PTR_W'(skid_count));
      for (int k = 0; k < SKID_ROWS; k++) begin
        assert (skid_valid[SKID_PTR_W'(skid_rd + SKID_PTR_W'(k))] ==
            (k < 32'(skid_count)));
      end
    end
  end

endmodule
