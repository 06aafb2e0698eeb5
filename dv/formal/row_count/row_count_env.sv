// Step commands as the scheduler sends them: all units ready, a tag reused only after
// both units reported it, and the layer fields of a descriptor that passed validation
module row_count_env
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  wdec_ready,
    input logic                  mac_ready,
    input logic                  wdec_done,
    input logic      [TAG_W-1:0] wdec_tag,
    input logic                  mac_done,
    input logic      [TAG_W-1:0] mac_tag
);

  logic [STEP_TAGS-1:0] wdec_busy;
  logic [STEP_TAGS-1:0] mac_busy;
  logic [DIM_W:0] in_rec;
  logic [DIM_W+2:0] rows_needed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdec_busy <= '0;
      mac_busy  <= '0;
    end else begin
      for (int t = 0; t < STEP_TAGS; t++) begin
        if (cmd_valid && (cmd.tag == TAG_W'(t))) begin
          wdec_busy[t] <= 1'b1;
          mac_busy[t]  <= 1'b1;
        end else begin
          if (wdec_done && (wdec_tag == TAG_W'(t))) begin
            wdec_busy[t] <= 1'b0;
          end
          if (mac_done && (mac_tag == TAG_W'(t))) begin
            mac_busy[t] <= 1'b0;
          end
        end
      end
    end
  end

  function automatic logic lanes_multiple(input logic [DIM_W-1:0] value);
    return value[LANE_W-1:0] == '0;
  endfunction

  assign in_rec = {1'b0, cmd.in_width} + {1'b0, cmd.rec_width};

  always_comb begin
    case (cmd.ltype)
      LT_LSTM, LT_PLSTM: rows_needed = (DIM_W + 3)'(cmd.cells) << 2;
      LT_GRU: rows_needed = ((DIM_W + 3)'(cmd.cells) << 1) + (DIM_W + 3)'(cmd.cells);
      default: rows_needed = (DIM_W + 3)'(cmd.cells);
    endcase
  end

  always_comb begin
    if (rst_n && cmd_valid) begin
      assume (wdec_ready && mac_ready);
      assume (!wdec_busy[cmd.tag] && !mac_busy[cmd.tag]);

      // Layer rules
      assume (cmd.in_width != '0 && lanes_multiple(cmd.in_width));
      assume (cmd.cells != '0);
      assume (32'(rows_needed) <= MAX_ROWS);
      assume (32'(cmd.gate_rows) == 32'(rows_needed));
      assume (32'(in_rec) <= MAX_COLS);
      assume (lanes_multiple(cmd.k_x) && cmd.k_x <= cmd.in_width);
      assume (lanes_multiple(cmd.k_h) && cmd.k_h <= cmd.rec_width);
      assume (cmd.k_x != '0 || cmd.k_h != '0);
      if (cmd.ltype == LT_PLSTM) begin
        assume (cmd.rec_width == cmd.proj);
        assume (32'(cmd.cells) <= MAX_COLS);
        assume (cmd.proj != '0 && 32'(cmd.proj) <= MAX_ROWS);
        assume (cmd.k_p != '0 && lanes_multiple(cmd.k_p) && cmd.k_p <= cmd.cells);
      end else begin
        assume (cmd.proj == '0 && cmd.k_p == '0);
        assume (cmd.rec_width == ((cmd.ltype == LT_FC) ? '0 : cmd.cells));
      end
    end
  end

endmodule
