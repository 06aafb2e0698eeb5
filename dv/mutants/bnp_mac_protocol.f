rtl/bnp_pkg.sv
dv/mutants/bnp_mac_protocol.sv
