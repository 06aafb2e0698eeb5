// State manager. It keeps the two-step command queue, prefetches the cell records of
// recurrent steps and deals them to the cell updates of both engines, and writes h state,
// outputs and cell records back with the columns taken in the order the units were dealt.
// A step is reported once every write of it has its response and no read of it is left.
module bnp_state
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnp_step_if.unit step,
    bnp_dma_rd_if.client st_rd,
    bnp_dma_wr_if.client st_wr,
    bnp_cstate_if.source cstate[ENGINES],
    bnp_col_if.sink col[ENGINES]
);

  localparam int QUEUE = 2;

  // Command queue
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] job_slot;
    logic [DIM_W-1:0] cells;
    logic [DIM_W-1:0] gate_units;
    logic [DIM_W-1:0] proj_units;
    logic [AXI_ADDR_W-1:0] h_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] c_addr;
    logic [STREAMS-1:0] active_mask;
    logic [STREAMS-1:0] zero_mask;
  } slot_cmd_t;

  slot_cmd_t cmd_fields;
  slot_cmd_t [QUEUE-1:0] slot_cmd;
  logic [QUEUE-1:0] slot_valid;
  logic [QUEUE-1:0] slot_new;
  logic [QUEUE-1:0][TAG_W-1:0] slot_tag;
  logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant;
  logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot;
  logic [QUEUE-1:0][DIM_W-1:0] slot_cells;
  logic [QUEUE-1:0][DIM_W-1:0] slot_gate_units;
  logic [QUEUE-1:0][DIM_W-1:0] slot_proj_units;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_out_addr;
  logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr;
  logic [QUEUE-1:0][STREAMS-1:0] slot_active_mask;
  logic [QUEUE-1:0][STREAMS-1:0] slot_zero_mask;
  logic [QUEUE-1:0] slot_drop;
  logic [QUEUE-1:0] unused_kill_hit;
  logic head;
  logic tail;
  logic push;
  logic unused_pop;

  // Unit status
  logic read_err_valid;
  logic read_err_slot;
  dma_err_e read_err;
  logic write_err_valid;
  logic write_err_slot;
  dma_err_e write_err;
  logic [QUEUE-1:0] slot_dealt;
  logic [QUEUE-1:0] slot_read_idle;
  logic [QUEUE-1:0] slot_last_seen;
  logic [QUEUE-1:0] slot_write_idle;
  logic [QUEUE-1:0] slot_finish;
  logic [QUEUE-1:0] slot_idle;
  logic [QUEUE-1:0] slot_error;
  status_e [QUEUE-1:0] slot_error_status;

  for (genvar s = 0; s < QUEUE; s++) begin : g_slot
    assign slot_new[s] = push && (tail == 1'(s));
    assign slot_tenant[s] = slot_cmd[s].tenant;
    assign slot_job_slot[s] = slot_cmd[s].job_slot;
    assign slot_cells[s] = slot_cmd[s].cells;
    assign slot_gate_units[s] = slot_cmd[s].gate_units;
    assign slot_proj_units[s] = slot_cmd[s].proj_units;
    assign slot_h_addr[s] = slot_cmd[s].h_addr;
    assign slot_out_addr[s] = slot_cmd[s].out_addr;
    assign slot_c_addr[s] = slot_cmd[s].c_addr;
    assign slot_active_mask[s] = slot_cmd[s].active_mask;
    assign slot_zero_mask[s] = slot_cmd[s].zero_mask;
  end

  // Cell records exist only for LSTM, projected LSTM and GRU steps
  always_comb begin
    cmd_fields = '{
        tenant: step.cmd.tenant,
        job_slot: step.cmd.slot,
        cells: (step.cmd.ltype == LT_FC) ? '0 : step.cmd.cells,
        gate_units: phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_GATE),
        proj_units: phase_units(step.cmd.ltype, step.cmd.cells, step.cmd.proj, PH_PROJ),
        h_addr: step.cmd.h_addr,
        out_addr: step.cmd.out_addr,
        c_addr: step.cmd.c_addr,
        active_mask: step.cmd.active_mask,
        zero_mask: step.cmd.zero_mask
    };
  end

  // Done in command order, judged at the head. A read error wins over a write error of
  // the same step in the same cycle.
  always_comb begin
    for (int s = 0; s < QUEUE; s++) begin
      slot_finish[s] = (head == 1'(s)) && slot_last_seen[s] && slot_write_idle[s] &&
          slot_read_idle[s] && (slot_dealt[s] || (slot_cells[s] == '0));
      slot_idle[s] = slot_write_idle[s] && slot_read_idle[s];
      slot_error[s] = (read_err_valid && (read_err_slot == 1'(s))) ||
          (write_err_valid && (write_err_slot == 1'(s)));
      if (read_err_valid && (read_err_slot == 1'(s))) begin
        slot_error_status[s] = (read_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end else begin
        slot_error_status[s] = (write_err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
      end
    end
  end

  bnp_step_queue #(
      .payload_t(slot_cmd_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_fields),
      .finish(slot_finish),
      .idle(slot_idle),
      .error_valid(slot_error),
      .error_status(slot_error_status),
      .head(head),
      .push(push),
      .push_index(tail),
      .pop(unused_pop),
      .entry_valid(slot_valid),
      .entry_tag(slot_tag),
      .entry_payload(slot_cmd),
      .entry_drop(slot_drop),
      .kill_hit(unused_kill_hit)
  );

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
      .slot_dealt(slot_dealt),
      .slot_read_idle(slot_read_idle)
  );

  bnp_state_writer #(
      .QUEUE(QUEUE)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .st_wr(st_wr),
      .col(col),
      .head(head),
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
      .slot_gate_units(slot_gate_units),
      .slot_proj_units(slot_proj_units),
      .write_err_valid(write_err_valid),
      .write_err_slot(write_err_slot),
      .write_err(write_err),
      .slot_last_seen(slot_last_seen),
      .slot_write_idle(slot_write_idle)
  );

endmodule
