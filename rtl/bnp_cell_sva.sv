// Protocol and ordering checks of bnp_cell, bound into every instance.
module bnp_cell_sva
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cmd_valid,
    input logic                                  cmd_ready,
    input logic      [    TAG_W-1:0]             cmd_tag,
    input step_cmd_t                             cmd,
    input logic                                  done_valid,
    input logic      [    TAG_W-1:0]             done_tag,
    input logic                                  kill_valid,
    input logic      [    TAG_W-1:0]             kill_tag,
    input logic                                  gate_valid,
    input logic                                  gate_pop,
    input logic      [    TAG_W-1:0]             gate_tag,
    input logic      [    ROW_W-1:0]             gate_index,
    input logic      [  CHUNK_W-1:0]             gate_chunk,
    input logic                                  cstate_valid,
    input logic                                  cstate_pop,
    input logic      [    TAG_W-1:0]             cstate_tag,
    input logic      [    COL_W-1:0]             cstate_cell,
    input logic      [  CHUNK_W-1:0]             cstate_chunk,
    input logic                                  col_valid,
    input logic                                  col_ready,
    input logic      [    TAG_W-1:0]             col_tag,
    input logic      [    ROW_W-1:0]             col_col,
    input logic                                  col_last,
    input logic                                  col_wr_h,
    input logic                                  col_wr_out,
    input logic                                  col_wr_c,
    input logic      [  STREAMS-1:0][  W8_W-1:0] col_h,
    input logic      [  STREAMS-1:0][CELL_W-1:0] col_c,
    input logic                                  mwr_valid,
    input logic      [    TAG_W-1:0]             mwr_tag,
    input logic      [    COL_W-1:0]             mwr_col,
    input logic                                  mwr_last,
    input logic                                  take,
    input logic                                  final_take,
    input logic                                  enable,
    input logic                                  column_write,
    input logic                                  hq_used,
    input logic      [ACT_LANES-1:0]             hq_fits,
    input logic                                  write_full
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Step protocol
  logic [1:0][TAG_W-1:0] accepted_tag;
  logic [1:0] accepted_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_count <= '0;
      accepted_tag   <= '0;
    end else begin
      unique case ({
        cmd_valid, done_valid
      })
        2'b10: begin
          accepted_tag[accepted_count[0]] <= cmd_tag;
          accepted_count <= accepted_count + 1'b1;
        end
        2'b01: begin
          accepted_tag[0] <= accepted_tag[1];
          accepted_count  <= accepted_count - 1'b1;
        end
        2'b11: begin
          if (accepted_count == 2'd1) begin
            accepted_tag[0] <= cmd_tag;
          end else begin
            accepted_tag[0] <= accepted_tag[1];
            accepted_tag[1] <= cmd_tag;
          end
        end
        default: ;
      endcase
    end
  end

  a_cmd_only_when_ready :
  assert property (cmd_valid |-> cmd_ready);

  a_queue_depth :
  assert property (accepted_count <= 2'd2);

  // The queue frees its entry in the cycle before the report shows
  a_ready_means_room :
  assert property (cmd_ready |-> accepted_count < 2'd2 || done_valid);

  a_room_when_empty :
  assert property (accepted_count == '0 |-> cmd_ready);

  a_done_in_order :
  assert property (done_valid |-> accepted_count != '0 && done_tag == accepted_tag[0]);

  // A step in which this engine has no unit is reported at most three cycles after it
  // is the oldest one outstanding
  logic cmd_empty;
  logic [1:0] accepted_empty;
  logic [2:0] head_age;

  assign cmd_empty = !engine_has_units(
      phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE), ENGINE
  ) && !engine_has_units(
      phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ), ENGINE
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_empty <= '0;
      head_age <= '0;
    end else begin
      unique case ({
        cmd_valid, done_valid
      })
        2'b10:   accepted_empty[accepted_count[0]] <= cmd_empty;
        2'b01:   accepted_empty[0] <= accepted_empty[1];
        2'b11: begin
          if (accepted_count == 2'd1) begin
            accepted_empty[0] <= cmd_empty;
          end else begin
            accepted_empty[0] <= accepted_empty[1];
            accepted_empty[1] <= cmd_empty;
          end
        end
        default: ;
      endcase
      if (done_valid || (cmd_valid && accepted_count == '0)) begin
        head_age <= 3'd1;
      end else if (head_age != 3'd7) begin
        head_age <= head_age + 1'b1;
      end
    end
  end

  a_empty_done :
  assert property (accepted_count != '0 && accepted_empty[0] |-> head_age <= 3'd3);

  // Units of each step, by tag, as dealt to this engine
  logic [STEP_TAGS-1:0] plstm;
  logic [STEP_TAGS-1:0][DIM_W-1:0] gate_units;
  logic [STEP_TAGS-1:0][DIM_W-1:0] proj_units;
  logic col_final;

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      plstm[cmd_tag] <= cmd.ltype == LT_PLSTM;
      gate_units[cmd_tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE);
      proj_units[cmd_tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ);
    end
  end

  // Only this engine's cells and rows come in, and the previous values of its own cells
  a_gate_own_unit :
  assert property (gate_valid |-> 32'(gate_index) % ENGINES == ENGINE);
  a_cstate_own_cell :
  assert property (cstate_valid |-> 32'(cstate_cell) % ENGINES == ENGINE);

  // Column and m_t of this engine's units. A column's last marks the engine's last unit
  // of the step's final phase, and an m_t last its last cell.
  assign col_final = (plstm[col_tag] && !col_wr_out) ?
      (32'(col_col) + ENGINES >= 32'(gate_units[col_tag])) &&
      !engine_has_units(
      proj_units[col_tag], ENGINE
  ) : (32'(col_col) + ENGINES >= 32'((plstm[col_tag] ? proj_units[col_tag] : gate_units[col_tag])));

  a_col_own_unit :
  assert property (col_valid |-> 32'(col_col) % ENGINES == ENGINE);
  a_col_last :
  assert property (col_valid |-> col_last == col_final);
  a_mwr_own_cell :
  assert property (mwr_valid |-> 32'(mwr_col) % ENGINES == ENGINE);
  a_mwr_last :
  assert property (mwr_valid |-> mwr_last == (32'(mwr_col) + ENGINES >= 32'(gate_units[mwr_tag])));

  // The previous cell value joined with a final gate chunk is the one of that chunk
  a_cstate_matches_gate :
  assert property (final_take |-> cstate_valid && cstate_pop && cstate_tag == gate_tag
                   && ROW_W'(cstate_cell) == gate_index && cstate_chunk == gate_chunk);

  a_take_pops_gate :
  assert property (take |-> gate_valid && gate_pop && enable);

  // Column handshake
  a_col_held :
  assert property (col_valid && !col_ready && !(kill_valid && kill_tag == col_tag)
                   |=> col_valid && $stable(
      col_tag
  ) && $stable(
      col_col
  ) && $stable(
      col_last
  ) && $stable(
      col_wr_h
  ) && $stable(
      col_wr_out
  ) && $stable(
      col_wr_c
  ) && $stable(
      col_h
  ) && $stable(
      col_c
  ));

  a_col_writes_something :
  assert property (col_valid |-> col_wr_h || col_wr_out || col_wr_c);

  // A chunk is never written into a buffer still waiting to be sent
  a_no_overwrite :
  assert property (column_write |-> !write_full);

  // Nothing of a step follows its last m_t
  logic [STEP_TAGS-1:0] mwr_closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mwr_closed <= '0;
    end else begin
      if (cmd_valid) begin
        mwr_closed[cmd_tag] <= 1'b0;
      end
      if (mwr_valid && mwr_last) begin
        mwr_closed[mwr_tag] <= 1'b1;
      end
    end
  end

  a_mwr_after_last :
  assert property (mwr_valid |-> !mwr_closed[mwr_tag]);

  // The output requantization takes hq at 16 bits
  a_hq_fits :
  assert property (hq_used |-> &hq_fits);

endmodule

bind bnp_cell bnp_cell_sva #(
    .ENGINE(ENGINE)
) u_cell_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(step.cmd_valid),
    .cmd_ready(step.cmd_ready),
    .cmd_tag(step.cmd.tag),
    .cmd(step.cmd),
    .done_valid(step.done_valid),
    .done_tag(step.done_tag),
    .kill_valid(step.kill_valid),
    .kill_tag(step.kill_tag),
    .gate_valid(gate_valid),
    .gate_pop(gate_pop),
    .gate_tag(gate_tag),
    .gate_index(gate_head.meta.index),
    .gate_chunk(gate_head.chunk),
    .cstate_valid(cstate_valid),
    .cstate_pop(cstate_pop),
    .cstate_tag(cstate_tag),
    .cstate_cell(cstate_head.cell_index),
    .cstate_chunk(cstate_head.chunk),
    .col_valid(col.valid),
    .col_ready(col.ready),
    .col_tag(col.tag),
    .col_col(col.col),
    .col_last(col.last),
    .col_wr_h(col.wr_h),
    .col_wr_out(col.wr_out),
    .col_wr_c(col.wr_c),
    .col_h(col.h),
    .col_c(col.c),
    .mwr_valid(mwr.valid),
    .mwr_tag(mwr.tag),
    .mwr_col(mwr.col),
    .mwr_last(mwr.last),
    .take(take),
    .final_take(take && intake == IN_FINAL),
    .enable(enable_q),
    .column_write(column_write),
    .write_full(column_q[write_sel_q].full),
    .hq_used(enable_q && item_valid_q[ST_HQ] && item_q[ST_HQ].from_hq),
    .hq_fits(hq_fits)
);
