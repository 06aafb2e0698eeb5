// State manager. It keeps the two-step command queue, prefetches the cell records of
// recurrent steps for the cell update, and writes h state, outputs and cell records back.
// A step is reported once every write of it has its response and no read of it is left.
module bnp_state
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_dma_rd_if.client st_rd,
    bnp_dma_wr_if.client st_wr,
    bnp_cstate_if.source cstate,
    bnp_col_if.sink col
);

  localparam int QUEUE = 2;

  // Command queue
  logic [QUEUE-1:0] slot_valid;
  logic [QUEUE-1:0] slot_new;
  logic [QUEUE-1:0][TAG_W-1:0] slot_tag;
  logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant;
  logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot;
  logic [QUEUE-1:0][DIM_W-1:0] slot_cells;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_out_addr;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr;
  logic [QUEUE-1:0][STREAMS-1:0] slot_active_mask;
  logic [QUEUE-1:0][STREAMS-1:0] slot_zero_mask;
  logic [QUEUE-1:0] slot_killed;
  logic [QUEUE-1:0] slot_failed;
  status_e slot_status[QUEUE];
  logic [QUEUE-1:0] slot_drop;
  logic head;
  logic tail;
  logic [1:0] count;
  logic push;

  // Unit status
  logic read_err_valid;
  logic read_err_slot;
  dma_err_e read_err;
  logic write_err_valid;
  logic write_err_slot;
  dma_err_e write_err;
  logic [QUEUE-1:0] slot_served;
  logic [QUEUE-1:0] slot_read_idle;
  logic [QUEUE-1:0] slot_last_seen;
  logic [QUEUE-1:0] slot_write_idle;
  logic done_ok;
  logic done_drop;
  logic done_now;

  assign push = step.cmd_valid;
  assign tail = (count == 2'd0) ? head : ~head;
  assign step.cmd_ready = (count != 2'd2);

  for (genvar s = 0; s < QUEUE; s++) begin : g_slot
    assign slot_drop[s] = slot_killed[s] | slot_failed[s];
    assign slot_new[s]  = push && (tail == 1'(s));
  end

  // Cell records exist only for LSTM, projected LSTM and GRU steps
  always_ff @(posedge clk) begin
    if (push) begin
      slot_tag[tail] <= step.cmd.tag;
      slot_tenant[tail] <= step.cmd.tenant;
      slot_job_slot[tail] <= step.cmd.slot;
      slot_cells[tail] <= (step.cmd.ltype == LT_FC) ? '0 : step.cmd.cells;
      slot_h_addr[tail] <= step.cmd.h_addr;
      slot_out_addr[tail] <= step.cmd.out_addr;
      slot_c_addr[tail] <= step.cmd.c_addr;
      slot_active_mask[tail] <= step.cmd.active_mask;
      slot_zero_mask[tail] <= step.cmd.zero_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_killed <= '0;
      slot_failed <= '0;
      for (int s = 0; s < QUEUE; s++) begin
        slot_status[s] <= ST_OK;
      end
      head  <= 1'b0;
      count <= '0;
    end else begin
      // Kills, then the first own error of a step
      for (int s = 0; s < QUEUE; s++) begin
        if (step.kill_valid && slot_valid[s] && (slot_tag[s] == step.kill_tag)) begin
          slot_killed[s] <= 1'b1;
        end
      end
      if (write_err_valid && !slot_drop[write_err_slot]) begin
        slot_failed[write_err_slot] <= 1'b1;
        slot_status[write_err_slot] <= (write_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end
      if (read_err_valid && !slot_drop[read_err_slot]) begin
        slot_failed[read_err_slot] <= 1'b1;
        slot_status[read_err_slot] <= (read_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end

      if (done_now) begin
        slot_valid[head] <= 1'b0;
        head <= ~head;
      end
      if (push) begin
        slot_valid[tail]  <= 1'b1;
        slot_killed[tail] <= step.kill_valid && (step.kill_tag == step.cmd.tag);
        slot_failed[tail] <= 1'b0;
        slot_status[tail] <= ST_OK;
      end
      count <= count + 2'(push) - 2'(done_now);
    end
  end

  // Done in command order
  assign done_ok = slot_valid[head] && !slot_drop[head] && slot_last_seen[head] &&
                   slot_write_idle[head] && slot_read_idle[head] &&
                   (slot_served[head] || (slot_cells[head] == '0));
  assign done_drop = slot_valid[head] && slot_drop[head] && slot_write_idle[head] &&
                     slot_read_idle[head];
  assign done_now = done_ok || done_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step.done_valid <= 1'b0;
      step.done_tag <= '0;
      step.done_status <= ST_OK;
    end else begin
      step.done_valid <= done_now;
      step.done_tag   <= slot_tag[head];
      if (done_ok) begin
        step.done_status <= ST_OK;
      end else if (slot_failed[head]) begin
        step.done_status <= slot_status[head];
      end else begin
        step.done_status <= ST_ABORTED;
      end
    end
  end

  bnp_state_prefetch #(
      .QUEUE(QUEUE)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .st_rd(st_rd),
      .cstate(cstate),
      .head(head),
      .slot_valid(slot_valid),
      .slot_new(slot_new),
      .slot_drop(slot_drop),
      .slot_tag(slot_tag),
      .slot_tenant(slot_tenant),
      .slot_job_slot(slot_job_slot),
      .slot_cells(slot_cells),
      .slot_c_addr(slot_c_addr),
      .slot_zero_mask(slot_zero_mask),
      .read_err_valid(read_err_valid),
      .read_err_slot(read_err_slot),
      .read_err(read_err),
      .slot_served(slot_served),
      .slot_read_idle(slot_read_idle)
  );

  bnp_state_writer #(
      .QUEUE(QUEUE)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .st_wr(st_wr),
      .col(col),
      .slot_valid(slot_valid),
      .slot_new(slot_new),
      .slot_drop(slot_drop),
      .slot_tag(slot_tag),
      .slot_tenant(slot_tenant),
      .slot_job_slot(slot_job_slot),
      .slot_h_addr(slot_h_addr),
      .slot_out_addr(slot_out_addr),
      .slot_c_addr(slot_c_addr),
      .slot_active_mask(slot_active_mask),
      .write_err_valid(write_err_valid),
      .write_err_slot(write_err_slot),
      .write_err(write_err),
      .slot_last_seen(slot_last_seen),
      .slot_write_idle(slot_write_idle)
  );

endmodule
