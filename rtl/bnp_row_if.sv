// Finished row sums from the MAC hold register to the activation unit
interface bnp_row_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  row_meta_t meta;
  logic [STREAMS-1:0][ACC_W-1:0] acc_x;
  logic [STREAMS-1:0][ACC_W-1:0] acc_h;

  modport source(output valid, output meta, output acc_x, output acc_h, input ready);
  modport sink(input valid, input meta, input acc_x, input acc_h, output ready);
  modport monitor(input valid, input meta, input acc_x, input acc_h, input ready);
endinterface
