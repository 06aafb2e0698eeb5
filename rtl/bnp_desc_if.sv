// Read port of the descriptor table; data follows one cycle after an accepted read
interface bnp_desc_if;
  import bnp_pkg::*;

  logic rd_valid;
  logic rd_ready;
  logic [JSLOT_W-1:0] rd_slot;
  logic [LAYER_W-1:0] rd_layer;
  logic rd_data_valid;
  layer_entry_t rd_data;

  modport reader(
      output rd_valid,
      input rd_ready,
      output rd_slot,
      output rd_layer,
      input rd_data_valid,
      input rd_data
  );
  modport owner(
      input rd_valid,
      output rd_ready,
      input rd_slot,
      input rd_layer,
      output rd_data_valid,
      output rd_data
  );
endinterface
