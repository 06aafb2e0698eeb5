// Operand read port of the MAC array and the phase handshake of the running step.
// Read data returns OPREAD_LATENCY cycles after rd_valid, with no back-pressure.
interface bnp_opread_if;
  import bnp_pkg::*;

  localparam int OPREAD_LATENCY = 2;

  logic rd_valid;
  logic rd_half;
  logic [LANES-1:0][OFFSET_W-1:0] rd_offset;
  logic [LANES-1:0][STREAMS-1:0][W8_W-1:0] rd_data;

  // Running step as the operand buffer sees it
  logic gate_ready;
  logic [TAG_W-1:0] gate_tag;
  logic gate_half;
  logic proj_ready;
  logic [TAG_W-1:0] proj_tag;
  logic proj_half;

  // Last read of a phase has been issued
  logic gate_end;
  logic proj_end;
  logic [TAG_W-1:0] end_tag;

  modport array(
      output rd_valid,
      output rd_half,
      output rd_offset,
      input rd_data,
      input gate_ready,
      input gate_tag,
      input gate_half,
      input proj_ready,
      input proj_tag,
      input proj_half,
      output gate_end,
      output proj_end,
      output end_tag
  );

  modport buffer(
      input rd_valid,
      input rd_half,
      input rd_offset,
      output rd_data,
      output gate_ready,
      output gate_tag,
      output gate_half,
      output proj_ready,
      output proj_tag,
      output proj_half,
      input gate_end,
      input proj_end,
      input end_tag
  );

  modport monitor(
      input rd_valid,
      input rd_half,
      input rd_offset,
      input rd_data,
      input gate_ready,
      input gate_tag,
      input gate_half,
      input proj_ready,
      input proj_tag,
      input proj_half,
      input gate_end,
      input proj_end,
      input end_tag
  );
endinterface
