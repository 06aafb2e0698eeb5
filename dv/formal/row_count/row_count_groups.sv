// Rules of the weight group stream between the weight decoder and the MAC array of row
// engine ENGINE, which gets the rows of its own units only. A step without a unit on
// the engine counts as taken in full at its command. The decoder proof asserts the
// rules (ASSUME_RULES = 0) and the MAC array proof assumes them (ASSUME_RULES = 1), so
// both halves check the same rules in the same module.
module row_count_groups
  import bnp_pkg::*;
  import row_count_pkg::*;
#(
    parameter bit ASSUME_RULES = 1'b0,
    parameter int ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  kill_valid,
    input logic      [TAG_W-1:0] kill_tag,

    input logic    grp_valid,
    input logic    grp_ready,
    input wgroup_t group
);

  // Step fields, and where each step stands at the interface
  fields_t   [STEP_TAGS-1:0] fields;
  logic      [STEP_TAGS-1:0] open;
  logic      [STEP_TAGS-1:0] final_taken;
  logic      [STEP_TAGS-1:0] row_open;
  row_meta_t [STEP_TAGS-1:0] next_meta;

  // Last group taken
  logic                      last_open;
  logic      [    TAG_W-1:0] last_tag;
  logic      [      K_W-1:0] last_count;

  logic                      take;
  logic      [    TAG_W-1:0] tag;
  logic      [      K_W-1:0] take_count;
  logic      [      K_W-1:0] take_groups;
  logic                      take_final;

  assign take = grp_valid && grp_ready;
  assign tag = group.tag;
  assign take_count = group.sor ? K_W'(1) : last_count + 1'b1;
  assign take_groups = groups_of(fields[tag], group.row);
  assign take_final = group.eor && final_of(fields[tag], group.row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      final_taken <= '0;
      row_open <= '0;
      last_open <= 1'b0;
    end else begin
      if (take) begin
        last_open <= !group.eor;
        last_tag <= tag;
        last_count <= take_count;
        row_open[tag] <= !group.eor;
        if (group.eor) begin
          next_meta[tag] <= next_row(fields[tag], group.row);
        end
        if (take_final) begin
          open[tag] <= 1'b0;
          final_taken[tag] <= 1'b1;
        end
      end

      // A run left open by a stopped step ends when its tag is reused
      if (cmd_valid) begin
        fields[cmd.tag] <= fields_of(cmd, ENGINE);
        open[cmd.tag] <= !empty_of(fields_of(cmd, ENGINE));
        final_taken[cmd.tag] <= empty_of(fields_of(cmd, ENGINE));
        row_open[cmd.tag] <= 1'b0;
        next_meta[cmd.tag] <= first_row(cmd.tag, fields_of(cmd, ENGINE), 1'b0);
        if (cmd.tag == (take ? tag : last_tag)) begin
          last_open <= 1'b0;
        end
      end

      // A group may still be taken in the cycle of its step's kill
      if (kill_valid) begin
        open[kill_tag] <= 1'b0;
      end
    end
  end

  // Rules of every group taken
  logic rule_tag;
  logic rule_open;
  logic rule_order;
  logic rule_phase;
  logic rule_start;
  logic rule_run;
  logic rule_count;
  logic rule_eor;

  assign rule_tag   = group.row.tag == tag;
  assign rule_open  = open[tag];
  assign rule_order = group.row == next_meta[tag];
  assign rule_phase = group.phase == phase_of(group.row);
  assign rule_start = group.sor == !row_open[tag];
  assign rule_run   = group.sor || (last_open && (last_tag == tag));
  assign rule_count = take_count <= take_groups;
  assign rule_eor   = group.eor == (take_count == take_groups);

  if (ASSUME_RULES) begin : g_assume
    always_comb begin
      if (rst_n && take) begin
        m_tag : assume (rule_tag);
        m_open : assume (rule_open);
        m_order : assume (rule_order);
        m_phase : assume (rule_phase);
        m_start : assume (rule_start);
        m_run : assume (rule_run);
        m_count : assume (rule_count);
        m_eor : assume (rule_eor);
      end
    end
  end else begin : g_assert
    always_comb begin
      if (rst_n && take) begin
        a_tag : assert (rule_tag);
        a_open : assert (rule_open);
        a_order : assert (rule_order);
        a_phase : assert (rule_phase);
        a_start : assert (rule_start);
        a_run : assert (rule_run);
        a_count : assert (rule_count);
        a_eor : assert (rule_eor);
      end
    end
  end

endmodule
