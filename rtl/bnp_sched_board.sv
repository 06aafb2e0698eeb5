// Dependency board of the tenant scheduler.
// Every job slot keeps, per layer, the frames done and an in-flight bit. Two
// registered stages turn the board into one wavefront choice per slot: first the
// ready bit of every layer, then the ready layer with the smallest l + t, the
// higher layer winning a tie.
module bnp_sched_board
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start
    input logic                   start_valid,
    input logic [    JSLOT_W-1:0] start_jslot,
    input logic [FRAME_CNT_W-1:0] start_frames,
    input logic [LAYER_CNT_W-1:0] start_layers,

    // Slots that may dispatch
    input logic [JOB_SLOTS-1:0] slot_open,

    // Dispatch
    input logic               dispatch,
    input logic [JSLOT_W-1:0] dispatch_jslot,
    input logic [LAYER_W-1:0] dispatch_layer,

    // Step retire
    input logic               retire_valid,
    input logic [JSLOT_W-1:0] retire_jslot,
    input logic [LAYER_W-1:0] retire_layer,
    input logic               retire_ok,

    // Wavefront choice per slot
    output logic [JOB_SLOTS-1:0]              slot_ready,
    output logic [JOB_SLOTS-1:0][LAYER_W-1:0] slot_layer,
    output logic [JOB_SLOTS-1:0][FRAME_W-1:0] slot_frame,

    // Board contents
    output logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0][FRAME_CNT_W-1:0] frames_done,
    output logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0]                  in_flight,
    output logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0]                  job_frames,
    output logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0]                  job_layers,
    output logic [JOB_SLOTS-1:0]                                   job_finished
);

  localparam int KEY_W = FRAME_CNT_W + 1;

  typedef struct packed {
    logic ready;
    logic [LAYER_W-1:0] layer;
    logic [KEY_W-1:0] key;
  } choice_t;

  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0] layer_ready;
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0] layer_ready_q;
  logic [JOB_SLOTS-1:0] slot_choice_ready;
  logic [JOB_SLOTS-1:0][LAYER_W-1:0] slot_choice_layer;

  // Later of two choices: smaller key, higher layer on a tie
  function automatic choice_t pick_choice(input choice_t low, input choice_t high);
    if (!high.ready) begin
      return low;
    end
    if (!low.ready || high.key <= low.key) begin
      return high;
    end
    return low;
  endfunction

  // Board updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_done <= '0;
      in_flight   <= '0;
      job_frames  <= '0;
      job_layers  <= '0;
    end else begin
      if (start_valid) begin
        frames_done[start_jslot] <= '0;
        in_flight[start_jslot]   <= '0;
        job_frames[start_jslot]  <= start_frames;
        job_layers[start_jslot]  <= start_layers;
      end
      if (dispatch) begin
        in_flight[dispatch_jslot][dispatch_layer] <= 1'b1;
      end
      if (retire_valid) begin
        in_flight[retire_jslot][retire_layer] <= 1'b0;
        if (retire_ok) begin
          frames_done[retire_jslot][retire_layer] <= frames_done[retire_jslot][retire_layer] + 1'b1;
        end
      end
    end
  end

  // Ready rule per layer
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        layer_ready[s][l] = slot_open[s] && (LAYER_CNT_W'(l) < job_layers[s]) && !in_flight[s][l]
            && (frames_done[s][l] < job_frames[s]);
        if (l > 0) begin
          layer_ready[s][l] = layer_ready[s][l] && (frames_done[s][l-1] > frames_done[s][l]);
        end
      end
    end
  end

  // Wavefront choice as a binary tree over the layers, stored as a heap with the
  // leaves at MAX_LAYERS - 1 and up. Frames done of a layer that is ready cannot
  // change until that layer is dispatched, so reading them live here is safe.
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      // The winning key itself is not needed
      /* verilator lint_off UNUSEDSIGNAL */
      choice_t node[2*MAX_LAYERS-1];
      /* verilator lint_on UNUSEDSIGNAL */
      for (int l = 0; l < MAX_LAYERS; l++) begin
        node[MAX_LAYERS-1+l].ready = layer_ready_q[s][l];
        node[MAX_LAYERS-1+l].layer = LAYER_W'(l);
        node[MAX_LAYERS-1+l].key   = KEY_W'(l) + KEY_W'(frames_done[s][l]);
      end
      for (int i = MAX_LAYERS - 2; i >= 0; i--) begin
        node[i] = pick_choice(node[2*i+1], node[2*i+2]);
      end
      slot_choice_ready[s] = node[0].ready;
      slot_choice_layer[s] = node[0].layer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_ready_q <= '0;
      slot_ready <= '0;
      slot_layer <= '0;
      slot_frame <= '0;
    end else begin
      layer_ready_q <= layer_ready;
      slot_ready <= slot_choice_ready;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        slot_layer[s] <= slot_choice_layer[s];
        slot_frame[s] <= frames_done[s][slot_choice_layer[s]][FRAME_W-1:0];
      end
    end
  end

  // Last layer has done every frame
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      logic [LAYER_W-1:0] last;
      last = LAYER_W'(job_layers[s] - 1'b1);
      job_finished[s] = (job_layers[s] != '0) && (frames_done[s][last] == job_frames[s]);
    end
  end

endmodule
