// Two-entry input buffer with a registered ready. The ready register says the buffer
// will have room in the next cycle, so a source that sends every cycle keeps full
// rate. Entries of a killed step lose their valid bit and are dropped when they
// reach the head.
module bnp_cell_skid
  import bnp_pkg::*;
#(
    parameter type T = logic
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             kill_valid,
    input  logic [TAG_W-1:0] kill_tag,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [TAG_W-1:0] in_tag,
    input  T                 in_data,
    output logic             out_valid,
    output logic [TAG_W-1:0] out_tag,
    output T                 out_data,
    input  logic             out_pop
);

  localparam int DEPTH = 2;

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][TAG_W-1:0] tag_q;
  T data_q[DEPTH];
  logic [1:0] count_q;
  logic [1:0] count_next;
  logic push;
  logic pop;
  logic [DEPTH-1:0] valid_kept;
  logic ready_q;

  assign push = in_valid && ready_q;
  assign pop = count_q != '0 && (out_pop || !valid_q[0]);
  assign count_next = count_q + 2'(push) - 2'(pop);
  assign in_ready = ready_q;

  assign out_valid = count_q != '0 && valid_q[0];
  assign out_tag = tag_q[0];
  assign out_data = data_q[0];

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      valid_kept[entry] = valid_q[entry] && !(kill_valid && kill_tag == tag_q[entry]);
    end
  end

  // The head is always entry 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= count_next < 2'(DEPTH);
      valid_q <= valid_kept;
      if (pop) begin
        valid_q[0] <= valid_kept[1];
        tag_q[0]   <= tag_q[1];
      end
      if (push) begin
        valid_q[int'(count_q)-int'(pop)] <= !(kill_valid && kill_tag == in_tag);
        tag_q[int'(count_q)-int'(pop)]   <= in_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      data_q[0] <= data_q[1];
    end
    if (push) begin
      data_q[int'(count_q)-int'(pop)] <= in_data;
    end
  end

endmodule
