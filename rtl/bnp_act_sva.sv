// Protocol and ordering checks of bnp_act, bound into every instance.
module bnp_act_sva
  import bnp_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cmd_valid,
    input logic                                     cmd_ready,
    input logic      [    TAG_W-1:0]                cmd_tag,
    input step_cmd_t                                cmd,
    input logic                                     done_valid,
    input logic      [    TAG_W-1:0]                done_tag,
    input logic                                     kill_valid,
    input logic      [    TAG_W-1:0]                kill_tag,
    input logic                                     row_valid,
    input logic                                     row_ready,
    input row_meta_t                                row_meta,
    input logic      [  STREAMS-1:0][    ACC_W-1:0] row_acc_x,
    input logic      [  STREAMS-1:0][    ACC_W-1:0] row_acc_h,
    input logic                                     gate_valid,
    input logic                                     gate_ready,
    input row_meta_t                                gate_meta,
    input logic      [  CHUNK_W-1:0]                gate_chunk,
    input logic      [ACT_LANES-1:0][ACT_OUT_W-1:0] gate_value,
    input logic                                     enable,
    input logic                                     fifo_push,
    input logic      [          1:0]                fifo_count,
    input logic                                     issue,
    input logic      [  CHUNK_W-1:0]                issue_chunk,
    input logic                                     r_write,
    input logic      [  CHUNK_W-1:0]                r_write_chunk,
    input row_meta_t                                r_write_meta,
    input logic                                     r_read,
    input logic      [  CHUNK_W-1:0]                r_read_chunk,
    input row_meta_t                                r_read_meta
);

  localparam logic [CHUNK_W-1:0] LAST_CHUNK = CHUNK_W'(ACT_CHUNKS - 1);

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

  // Rows and chunks of this engine's units only, and within the phase's count
  logic [STEP_TAGS-1:0][DIM_W-1:0] gate_units;
  logic [STEP_TAGS-1:0][DIM_W-1:0] proj_units;
  logic [31:0] row_units;

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      gate_units[cmd_tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE);
      proj_units[cmd_tag] <= phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ);
    end
  end

  assign row_units = 32'((row_meta.kind == RK_PROJ) ? proj_units[row_meta.tag] :
                                                      gate_units[row_meta.tag]);

  a_row_own_unit :
  assert property (row_valid |-> 32'(row_meta.index) % ENGINES == ENGINE);
  a_row_in_phase :
  assert property (row_valid && row_ready |-> 32'(row_meta.index) < row_units);
  a_gate_own_unit :
  assert property (gate_valid |-> 32'(gate_meta.index) % ENGINES == ENGINE);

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

  // A row stays in the hold register until taken. A row of a killed step may be
  // withdrawn from its kill cycle on, but no other row takes its place in that cycle.
  a_row_held :
  assert property (row_valid && !row_ready |=> !row_valid || ($stable(
      row_meta
  ) && $stable(
      row_acc_x
  ) && $stable(
      row_acc_h
  )));

  a_row_withdrawn_only_on_kill :
  assert property (row_valid && !row_ready |=> row_valid || (kill_valid && kill_tag == $past(
      row_meta.tag
  )) || $past(
      kill_valid && kill_tag == row_meta.tag
  ));

  // A row leaves the hold register exactly when its last chunk issues
  a_row_taken_at_last_chunk :
  assert property (row_valid && row_ready |-> issue && issue_chunk == LAST_CHUNK);

  a_last_chunk_only_when_taken :
  assert property (issue && issue_chunk == LAST_CHUNK |-> row_valid && row_ready);

  a_issue_enabled :
  assert property (issue |-> enable && row_valid);

  // Chunks of a row issue in order. A kill may cut a row short, so the order is
  // checked again from the next row that issues its last chunk undisturbed.
  logic [CHUNK_W-1:0] expected_chunk;
  logic order_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_chunk <= '0;
      order_known <= 1'b1;
    end else if (kill_valid) begin
      order_known <= 1'b0;
    end else if (issue) begin
      expected_chunk <= issue_chunk == LAST_CHUNK ? '0 : issue_chunk + 1'b1;
      if (issue_chunk == LAST_CHUNK) begin
        order_known <= 1'b1;
      end
    end
  end

  a_issue_order :
  assert property (issue && order_known |-> issue_chunk == expected_chunk);

  // An n chunk is scaled by the r values of its own cell
  row_meta_t [ACT_CHUNKS-1:0] r_written_meta;
  logic [ACT_CHUNKS-1:0] r_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_written <= '0;
      r_written_meta <= '0;
    end else if (r_write) begin
      r_written[r_write_chunk] <= 1'b1;
      r_written_meta[r_write_chunk] <= r_write_meta;
    end
  end

  a_n_reads_own_r :
  assert property (r_read |-> r_written[r_read_chunk] &&
                   r_written_meta[r_read_chunk].tag == r_read_meta.tag &&
                   r_written_meta[r_read_chunk].index == r_read_meta.index);

  // Gate handshake

  a_gate_held :
  assert property (gate_valid && !gate_ready && !(kill_valid && kill_tag == gate_meta.tag)
                   |=> gate_valid && $stable(
      gate_meta
  ) && $stable(
      gate_chunk
  ) && $stable(
      gate_value
  ));

  // Chunks of a row leave in order, unless a kill cut the row short
  logic previous_valid;
  row_meta_t previous_meta;
  logic [CHUNK_W-1:0] previous_chunk;
  logic killed_since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
      previous_meta  <= '0;
      previous_chunk <= '0;
      killed_since   <= 1'b0;
    end else if (gate_valid && gate_ready) begin
      previous_valid <= 1'b1;
      previous_meta  <= gate_meta;
      previous_chunk <= gate_chunk;
      killed_since   <= kill_valid;
    end else if (kill_valid) begin
      killed_since <= 1'b1;
    end
  end

  a_chunk_order :
  assert property (gate_valid && gate_ready && previous_valid && !killed_since
                   |-> (previous_chunk == LAST_CHUNK ? gate_chunk == '0 :
                        gate_chunk == previous_chunk + 1'b1 && gate_meta == previous_meta));

  // Output buffer
  a_fifo_bound :
  assert property (fifo_count <= 2'd2);

  a_push_only_enabled :
  assert property (fifo_push |-> enable);

endmodule

bind bnp_act bnp_act_sva #(
    .ENGINE(ENGINE)
) u_act_sva (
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
    .row_valid(row.valid),
    .row_ready(row.ready),
    .row_meta(row.meta),
    .row_acc_x(row.acc_x),
    .row_acc_h(row.acc_h),
    .gate_valid(gate.valid),
    .gate_ready(gate.ready),
    .gate_meta(gate.meta),
    .gate_chunk(gate.chunk),
    .gate_value(gate.value),
    .enable(enable_q),
    .fifo_push(fifo_push),
    .fifo_count(fifo_count_q),
    .issue(issue),
    .issue_chunk(chunk_q),
    .r_write(enable_q && item_valid_q[ST_R_OUT] && item_q[ST_R_OUT].gru_r),
    .r_write_chunk(item_q[ST_R_OUT].chunk),
    .r_write_meta(item_q[ST_R_OUT].meta),
    .r_read(enable_q && item_valid_q[ST_SCALE] && item_q[ST_SCALE].gru_n),
    .r_read_chunk(item_q[ST_SCALE].chunk),
    .r_read_meta(item_q[ST_SCALE].meta)
);
