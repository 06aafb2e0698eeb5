// Projection input m_t from the cell update into the claimed operand half
interface bnp_mwr_if;
  import bnp_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  logic [COL_W-1:0] col;
  logic last;
  logic [STREAMS-1:0][W8_W-1:0] data;

  modport source(output valid, output tag, output col, output last, output data);
  modport sink(input valid, input tag, input col, input last, input data);
  modport monitor(input valid, input tag, input col, input last, input data);
endinterface
