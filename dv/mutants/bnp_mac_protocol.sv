// MAC array input rules for the from-reset equivalence proofs
module bnp_mac_protocol
  import bnp_pkg::*;
(
    // Named after the flat wrapper's ports, so equiv connects them by name. The array's
    // outputs among them are the gold side's.
    input logic clk,
    input logic rst_n,
    input logic step__cmd_valid,
    input step_cmd_t step__cmd,
    input logic step__cmd_ready,
    input logic step__done_valid,
    input logic [TAG_W-1:0] step__done_tag,
    input logic step__kill_valid,
    input logic [TAG_W-1:0] step__kill_tag,
    input logic grp__valid,
    input wgroup_t grp__group,
    input logic grp__ready
);

  logic take;
  logic [TAG_W-1:0] tag;
  logic [STEP_TAGS-1:0] busy;
  logic [STEP_TAGS-1:0] open;
  logic [STEP_TAGS-1:0] row_open;
  logic last_open;
  logic [TAG_W-1:0] last_tag;

  assign take = grp__valid && grp__ready;
  assign tag  = grp__group.tag;

  // A step is open from its command to its kill. Unlike the row count rules, the final
  // group does not close it here, which only allows more inputs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      open <= '0;
      row_open <= '0;
      last_open <= 1'b0;
    end else begin
      if (take) begin
        row_open[tag] <= !grp__group.eor;
        last_open <= !grp__group.eor;
        last_tag <= tag;
      end
      if (step__done_valid) begin
        busy[step__done_tag] <= 1'b0;
      end
      if (step__cmd_valid) begin
        busy[step__cmd.tag] <= 1'b1;
        open[step__cmd.tag] <= 1'b1;
        row_open[step__cmd.tag] <= 1'b0;
        if (step__cmd.tag == (take ? tag : last_tag)) begin
          last_open <= 1'b0;
        end
      end
      if (step__kill_valid) begin
        open[step__kill_tag] <= 1'b0;
      end
    end
  end

  // Each rule is one of the row count proof's, or weaker, so every input that keeps those
  // rules keeps these
  always_comb begin
    if (rst_n && step__cmd_valid) begin
      m_cmd_ready : assume (step__cmd_ready);
      m_cmd_free : assume (!busy[step__cmd.tag]);
    end
    if (rst_n && take) begin
      m_open : assume (open[tag]);
      m_start : assume (grp__group.sor == !row_open[tag]);
      m_run : assume (grp__group.sor || (last_open && (last_tag == tag)));
    end
  end

endmodule
