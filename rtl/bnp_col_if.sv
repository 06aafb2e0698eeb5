// Finished columns from the cell update to the state manager
interface bnp_col_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  logic [TAG_W-1:0] tag;
  logic [ROW_W-1:0] col;
  logic wr_h;
  logic wr_out;
  logic wr_c;
  logic last;
  logic [STREAMS-1:0][W8_W-1:0] h;
  logic [STREAMS-1:0][CELL_W-1:0] c;

  modport source(
      output valid,
      output tag,
      output col,
      output wr_h,
      output wr_out,
      output wr_c,
      output last,
      output h,
      output c,
      input ready
  );
  modport sink(
      input valid,
      input tag,
      input col,
      input wr_h,
      input wr_out,
      input wr_c,
      input last,
      input h,
      input c,
      output ready
  );
  modport monitor(
      input valid,
      input tag,
      input col,
      input wr_h,
      input wr_out,
      input wr_c,
      input last,
      input h,
      input c,
      input ready
  );
endinterface
