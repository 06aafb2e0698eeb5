// Step command queue checker, bound into every bnp_step_queue
module bnp_step_queue_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [TAG_W-1:0] cmd_tag,
    input logic kill_valid,
    input logic [TAG_W-1:0] kill_tag,
    input logic done_valid,
    input logic [TAG_W-1:0] done_tag,
    input status_e done_status,
    input logic [1:0] finish,
    input logic [1:0] idle,
    input logic [1:0] error_valid,
    input status_e [1:0] error_status,
    input logic head,
    input logic push,
    input logic push_index,
    input logic pop,
    input logic [1:0] valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Commands owed a done, oldest first
  logic [3:0][TAG_W-1:0] owed_tag;
  logic [2:0] owed_count;
  logic pop_q;

  // What each entry has seen since it was taken
  logic [1:0][TAG_W-1:0] seen_tag;
  logic [1:0] seen_kill;
  logic [1:0] seen_error;
  logic [1:0] seen_finish;
  status_e [1:0] seen_status;

  // Status the next done must carry
  status_e expect_status;
  logic expect_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_count <= '0;
      pop_q <= 1'b0;
      seen_kill <= '0;
      seen_error <= '0;
      seen_finish <= '0;
      expect_status <= ST_OK;
      expect_killed <= 1'b0;
    end else begin
      pop_q <= pop;

      if (done_valid && !push) begin
        owed_tag   <= owed_tag >> TAG_W;
        owed_count <= owed_count - 1'b1;
      end else if (push && !done_valid) begin
        owed_tag[owed_count[1:0]] <= cmd_tag;
        owed_count <= owed_count + 1'b1;
      end else if (push && done_valid) begin
        owed_tag <= owed_tag >> TAG_W;
        owed_tag[owed_count[1:0]-1'b1] <= cmd_tag;
      end

      for (int e = 0; e < 2; e++) begin
        if (valid[e] && kill_valid && (kill_tag == seen_tag[e])) begin
          seen_kill[e] <= 1'b1;
        end
        if (valid[e] && error_valid[e] && !seen_kill[e] && !seen_error[e]) begin
          seen_error[e]  <= 1'b1;
          seen_status[e] <= error_status[e];
        end
        if (valid[e] && finish[e]) begin
          seen_finish[e] <= 1'b1;
        end
      end

      if (pop) begin
        expect_killed <= seen_kill[head];
        if (seen_error[head]) begin
          expect_status <= seen_status[head];
        end else if (seen_kill[head]) begin
          expect_status <= ST_ABORTED;
        end else begin
          expect_status <= ST_OK;
        end
      end

      if (push) begin
        seen_tag[push_index] <= cmd_tag;
        seen_kill[push_index] <= kill_valid && (kill_tag == cmd_tag);
        seen_error[push_index] <= 1'b0;
        seen_finish[push_index] <= 1'b0;
      end
    end
  end

  // Command side
  a_ready_from_state :
  assert property (cmd_ready == !(valid[0] && valid[1]));
  a_cmd_when_ready :
  assert property (cmd_valid |-> cmd_ready);
  a_push_free :
  assert property (push |-> !valid[push_index]);
  a_head_oldest :
  assert property (valid[!head] |-> valid[head]);
  a_tags_distinct :
  assert property (valid[0] && valid[1] |-> seen_tag[0] != seen_tag[1]);

  // One done per command, in command order
  a_owed_count :
  assert property (32'(owed_count) == $countones(valid) + 32'(pop_q));
  a_done_after_pop :
  assert property (done_valid == pop_q);
  a_done_owed :
  assert property (done_valid |-> owed_count != '0);
  a_done_in_order :
  assert property (done_valid |-> done_tag == owed_tag[0]);

  // A done waits for the finish, or for a dropped entry to leave the unit
  a_pop_valid :
  assert property (pop |-> valid[head]);
  a_pop_finished :
  assert property (pop && !seen_kill[head] && !seen_error[head] |->
      finish[head] || seen_finish[head]);
  a_pop_drop_idle :
  assert property (pop && (seen_kill[head] || seen_error[head]) |-> idle[head]);

  // Status: the first own error, else aborted after a kill, else OK
  a_done_status :
  assert property (done_valid |-> done_status == expect_status);
  a_killed_not_ok :
  assert property (done_valid && expect_killed |-> done_status != ST_OK);

endmodule

bind bnp_step_queue bnp_step_queue_sva u_step_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(step.cmd_valid),
    .cmd_ready(step.cmd_ready),
    .cmd_tag(step.cmd.tag),
    .kill_valid(step.kill_valid),
    .kill_tag(step.kill_tag),
    .done_valid(step.done_valid),
    .done_tag(step.done_tag),
    .done_status(step.done_status),
    .finish(finish),
    .idle(idle),
    .error_valid(error_valid),
    .error_status(error_status),
    .head(head),
    .push(push),
    .push_index(push_index),
    .pop(pop),
    .valid(valid)
);
