// Previous cell state (LSTM c, GRU h) per cell and chunk, in cell order
interface bnp_cstate_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [COL_W-1:0] cell_index;
  logic [CHUNK_W-1:0] chunk;
  logic [ACT_LANES-1:0][CELL_W-1:0] value;

  modport source(
      output valid,
      output tag,
      output cell_index,
      output chunk,
      output value,
      input ready
  );
  modport sink(input valid, input tag, input cell_index, input chunk, input value, output ready);
  modport monitor(input valid, input tag, input cell_index, input chunk, input value, input ready);
endinterface
