// Row counts in the MAC array: every row accumulated holds exactly the groups that the
// weight decoder gave it, one row at a time, and each step's finished rows leave the
// array once each, in the order they came in, all of them when the step is reported OK
module bnp_mac_rows_sva
  import bnp_pkg::*;
#(
    parameter int PIPE_STAGES = 5
) (
    input logic clk,
    input logic rst_n,

    input logic             cmd_valid,
    input logic [TAG_W-1:0] cmd_tag,

    // Groups taken, the skid and issue registers, and the read stages
    input logic                        grp_valid,
    input logic                        grp_ready,
    input wgroup_t                     group,
    input logic                        spare_valid,
    input logic                        s0_take,
    input logic                        s0_fire,
    input logic                        s0_eor,
    input row_meta_t                   s0_row,
    input logic      [PIPE_STAGES-1:0] stage_valid,

    // Accumulate stage
    input logic      [TAG_W-1:0] acc_tag,
    input logic                  acc_sor,
    input logic                  acc_eor,
    input row_meta_t             acc_meta,

    input logic      row_valid,
    input logic      row_ready,
    input row_meta_t row_meta,

    input logic                done_valid,
    input logic    [TAG_W-1:0] done_tag,
    input status_e             done_status
);

  localparam int GIVEN_W = K_W;

  // Groups given to the current row at the input, carried along with each group
  logic in_take;
  logic [GIVEN_W-1:0] in_count;
  logic [GIVEN_W-1:0] in_next;
  logic [GIVEN_W-1:0] spare_given;
  logic [GIVEN_W-1:0] s0_given;
  logic [PIPE_STAGES-1:0][GIVEN_W-1:0] stage_given;

  assign in_take = grp_valid && grp_ready;
  assign in_next = group.sor ? GIVEN_W'(1) : in_count + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count <= '0;
    end else if (in_take) begin
      in_count <= in_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_take) begin
      s0_given <= spare_valid ? spare_given : in_next;
    end
    if (!s0_take && !spare_valid && grp_valid) begin
      spare_given <= in_next;
    end
    stage_given <= {stage_given[PIPE_STAGES-2:0], s0_given};
  end

  // Group run at the accumulate stage
  logic acc_valid;
  logic acc_open;
  logic [TAG_W-1:0] run_tag;
  row_meta_t run_meta;
  logic [GIVEN_W-1:0] acc_count;
  logic [GIVEN_W-1:0] acc_next;

  assign acc_valid = stage_valid[PIPE_STAGES-1];
  assign acc_next  = acc_sor ? GIVEN_W'(1) : acc_count + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_open  <= 1'b0;
      acc_count <= '0;
    end else if (acc_valid) begin
      acc_open  <= !acc_eor;
      run_tag   <= acc_tag;
      run_meta  <= acc_meta;
      acc_count <= acc_next;
    end
  end

  // Rows whose last group was read and not dropped, by step, in order
  row_meta_t rows[STEP_TAGS][$];
  logic out_take;
  logic out_expected;
  logic [STEP_TAGS-1:0] rows_empty;

  assign out_take = row_valid && row_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < STEP_TAGS; t++) begin
        rows[t].delete();
      end
    end else begin
      if (s0_fire && s0_eor) begin
        rows[s0_row.tag].push_back(s0_row);
      end
      if (out_take && (rows[row_meta.tag].size() != 0)) begin
        void'(rows[row_meta.tag].pop_front());
      end
      if (cmd_valid) begin
        rows[cmd_tag].delete();
      end
    end
  end

  always_comb begin
    out_expected = (rows[row_meta.tag].size() != 0) && (rows[row_meta.tag][0] == row_meta);
    for (int t = 0; t < STEP_TAGS; t++) begin
      rows_empty[t] = rows[t].size() == 0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_acc_same_row :
  assert property (acc_valid && !acc_sor |-> acc_open && acc_tag == run_tag && acc_meta == run_meta);
  a_acc_given :
  assert property (acc_valid |-> acc_next == stage_given[PIPE_STAGES-1]);
  a_out_order :
  assert property (out_take |-> out_expected);
  a_out_all :
  assert property (done_valid && done_status == ST_OK |-> rows_empty[done_tag]);

endmodule

bind bnp_mac bnp_mac_rows_sva #(
    .PIPE_STAGES(PIPE_STAGES)
) u_rows_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (step.cmd_valid && step.cmd_ready),
    .cmd_tag    (step.cmd.tag),
    .grp_valid  (grp.valid),
    .grp_ready  (grp.ready),
    .group      (grp.group),
    .spare_valid(spare_valid),
    .s0_take    (s0_take),
    .s0_fire    (s0_fire),
    .s0_eor     (s0.eor),
    .s0_row     (s0.row),
    .stage_valid(stage_valid),
    .acc_tag    (stage[PIPE_STAGES-1].tag),
    .acc_sor    (stage[PIPE_STAGES-1].sor),
    .acc_eor    (stage[PIPE_STAGES-1].eor),
    .acc_meta   (stage[PIPE_STAGES-1].meta),
    .row_valid  (row.valid),
    .row_ready  (row.ready),
    .row_meta   (row.meta),
    .done_valid (step.done_valid),
    .done_tag   (step.done_tag),
    .done_status(step.done_status)
);
