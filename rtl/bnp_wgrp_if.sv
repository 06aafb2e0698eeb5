// Weight group stream from the weight decoder to the MAC array, one group per cycle
interface bnp_wgrp_if;
  import bnp_pkg::*;

  logic valid;
  logic ready;
  wgroup_t group;

  modport source(output valid, output group, input ready);
  modport sink(input valid, input group, output ready);
  modport monitor(input valid, input group, input ready);
endinterface
