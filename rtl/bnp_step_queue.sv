// Two-entry step command queue shared by the datapath units. It keeps each command's tag
// and the unit's own fields, and reports one done per command in command order. A finish
// may be a pulse or a level. A kill or the first own error drops an entry, which is then
// reported once the unit raises idle for it, with the error if there was one.
module bnp_step_queue
  import bnp_pkg::*;
#(
    parameter type payload_t = logic
) (
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    input payload_t cmd_payload,

    // Unit events, per entry
    input logic [1:0] finish,
    input logic [1:0] idle,
    input logic [1:0] error_valid,
    input status_e [1:0] error_status,

    // Queue state for the unit
    output logic head,
    output logic push,
    output logic push_index,
    output logic pop,
    output logic [1:0] entry_valid,
    output logic [1:0][TAG_W-1:0] entry_tag,
    output payload_t [1:0] entry_payload,
    output logic [1:0] entry_drop,
    output logic [1:0] kill_hit
);

  logic [1:0] valid;
  logic [1:0][TAG_W-1:0] tag;
  payload_t [1:0] payload;
  logic [1:0] killed;
  logic [1:0] failed;
  logic [1:0] finished;
  status_e [1:0] status;
  logic [1:0] drop;
  logic kill_on_push;

  // Room and entry choice, from registered state only
  assign step.cmd_ready = !(valid[0] && valid[1]);
  assign push = step.cmd_valid && step.cmd_ready;
  assign push_index = valid[head] ? !head : head;

  // A kill in the push cycle can only name the new command, because a tag is reused
  // only after every unit has reported it.
  assign kill_on_push = step.kill_valid && (step.kill_tag == step.cmd.tag);

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      kill_hit[e] = valid[e] && step.kill_valid && (step.kill_tag == tag[e]);
      drop[e] = killed[e] || failed[e];
    end
  end

  assign pop = valid[head] && (drop[head] ? idle[head] : (finish[head] || finished[head]));

  always_ff @(posedge clk) begin
    if (push) begin
      tag[push_index] <= step.cmd.tag;
      payload[push_index] <= cmd_payload;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      head <= 1'b0;
      killed <= '0;
      failed <= '0;
      finished <= '0;
      status <= {ST_OK, ST_OK};
      step.done_valid <= 1'b0;
      step.done_tag <= '0;
      step.done_status <= ST_OK;
    end else begin
      // The status comes from registered flags, so a kill in the cycle the done is decided
      // is too late and the step is reported as it stood.
      step.done_valid <= pop;
      if (pop) begin
        step.done_tag <= tag[head];
        if (failed[head]) begin
          step.done_status <= status[head];
        end else if (killed[head]) begin
          step.done_status <= ST_ABORTED;
        end else begin
          step.done_status <= ST_OK;
        end
        valid[head] <= 1'b0;
        head <= !head;
      end

      // Kills, first own error, finish
      for (int e = 0; e < 2; e++) begin
        if (kill_hit[e]) begin
          killed[e] <= 1'b1;
        end
        if (valid[e] && error_valid[e] && !drop[e]) begin
          failed[e] <= 1'b1;
          status[e] <= error_status[e];
        end
        if (valid[e] && finish[e]) begin
          finished[e] <= 1'b1;
        end
      end

      if (push) begin
        valid[push_index] <= 1'b1;
        killed[push_index] <= kill_on_push;
        failed[push_index] <= 1'b0;
        finished[push_index] <= 1'b0;
        status[push_index] <= ST_OK;
      end
    end
  end

  assign entry_valid = valid;
  assign entry_tag = tag;
  assign entry_payload = payload;
  assign entry_drop = drop;

endmodule
