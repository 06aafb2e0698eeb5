// Every row the MAC array accumulates holds exactly K / LANES groups of one row, and
// each step's rows leave the array once each and in order, all of them when the step
// is reported OK
module row_count_rows
  import bnp_pkg::*;
  import row_count_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                      cmd_valid,
    input step_cmd_t                 cmd,
    input fields_t   [STEP_TAGS-1:0] fields,

    // Groups at the accumulate stage
    input logic                  acc_valid,
    input logic      [TAG_W-1:0] acc_tag,
    input logic                  acc_sor,
    input logic                  acc_eor,
    input row_meta_t             acc_meta,

    // Rows taken from the array
    input logic      row_valid,
    input logic      row_ready,
    input row_meta_t row_meta,

    input logic                done_valid,
    input logic    [TAG_W-1:0] done_tag,
    input status_e             done_status
);

  // Group runs at the accumulate stage
  logic acc_open;
  logic [TAG_W-1:0] run_tag;
  row_meta_t run_meta;
  logic [K_W-1:0] acc_count;
  logic [K_W-1:0] acc_next;
  logic [K_W-1:0] acc_groups;

  assign acc_next   = acc_sor ? K_W'(1) : acc_count + 1'b1;
  assign acc_groups = groups_of(fields[acc_tag], acc_meta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_open <= 1'b0;
    end else begin
      if (acc_valid) begin
        acc_open  <= !acc_eor;
        run_tag   <= acc_tag;
        run_meta  <= acc_meta;
        acc_count <= acc_next;
      end
      if (cmd_valid && (cmd.tag == (acc_valid ? acc_tag : run_tag))) begin
        acc_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && acc_valid) begin
      if (!acc_sor) begin
        a_acc_same_row : assert (acc_open && (acc_tag == run_tag) && (acc_meta == run_meta));
      end
      a_acc_count : assert (acc_next <= acc_groups);
      a_acc_eor : assert (acc_eor == (acc_next == acc_groups));
    end
  end

  // Rows leaving the array
  row_meta_t [STEP_TAGS-1:0] out_next;
  logic [STEP_TAGS-1:0] out_done;
  logic out_take;
  logic [TAG_W-1:0] out_tag;

  assign out_take = row_valid && row_ready;
  assign out_tag  = row_meta.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_done <= '0;
    end else begin
      if (out_take) begin
        out_next[out_tag] <= next_row(fields[out_tag], row_meta);
        if (final_of(fields[out_tag], row_meta)) begin
          out_done[out_tag] <= 1'b1;
        end
      end
      if (cmd_valid) begin
        out_next[cmd.tag] <= first_row(cmd.tag, fields_of(cmd, ENGINE), 1'b0);
        out_done[cmd.tag] <= empty_of(fields_of(cmd, ENGINE));
      end
    end
  end

  always_comb begin
    if (rst_n && out_take) begin
      a_out_once : assert (!out_done[out_tag]);
      a_out_order : assert (row_meta == out_next[out_tag]);
    end
    if (rst_n && done_valid && (done_status == ST_OK)) begin
      a_out_all : assert (out_done[done_tag]);
    end
  end

endmodule
