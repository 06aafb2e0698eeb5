// Protocol and ordering checks of bnp_act, bound into every instance.
module bnp_act_sva
  import bnp_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cmd_valid,
    input logic                                     cmd_ready,
    input logic      [    TAG_W-1:0]                cmd_tag,
    input logic                                     done_valid,
    input logic      [    TAG_W-1:0]                done_tag,
    input logic                                     kill_valid,
    input logic      [    TAG_W-1:0]                kill_tag,
    input logic                                     row_valid,
    input logic                                     row_ready,
    input logic                                     gate_valid,
    input logic                                     gate_ready,
    input row_meta_t                                gate_meta,
    input logic      [  CHUNK_W-1:0]                gate_chunk,
    input logic      [ACT_LANES-1:0][ACT_OUT_W-1:0] gate_value,
    input logic                                     enable,
    input logic                                     fifo_push,
    input logic      [          1:0]                fifo_count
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

  // Row and gate handshakes
  a_row_ready_with_valid :
  assert property (row_ready |-> row_valid);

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

bind bnp_act bnp_act_sva u_act_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(step.cmd_valid),
    .cmd_ready(step.cmd_ready),
    .cmd_tag(step.cmd.tag),
    .done_valid(step.done_valid),
    .done_tag(step.done_tag),
    .kill_valid(step.kill_valid),
    .kill_tag(step.kill_tag),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .gate_valid(gate.valid),
    .gate_ready(gate.ready),
    .gate_meta(gate.meta),
    .gate_chunk(gate.chunk),
    .gate_value(gate.value),
    .enable(enable_q),
    .fifo_push(fifo_push),
    .fifo_count(fifo_count_q)
);
