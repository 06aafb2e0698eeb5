// Activated values, ACT_LANES streams per transfer. Gate rows carry Q14 values,
// projection and FC rows carry their final INT8 result sign-extended.
interface bnp_gate_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  row_meta_t meta;
  logic [CHUNK_W-1:0] chunk;
  logic [ACT_LANES-1:0][ACT_OUT_W-1:0] value;

  modport source(output valid, output meta, output chunk, output value, input ready);
  modport sink(input valid, input meta, input chunk, input value, output ready);
  modport monitor(input valid, input meta, input chunk, input value, input ready);
endinterface
