`verilator_config
// Package constants document the memory formats, and not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*/bnp_pkg.sv"
// The shared FIFO's fill count and full flag are left open where a user tracks space itself
lint_off -rule PINCONNECTEMPTY -file "*/bnp_dma_*.sv"
// Interfaces carry whole records; some fields are read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*/bnp_step_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bnp_job_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bnp_cstate_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bnp_dma_wr_if.sv"
// The request record's length field is used when the request is issued, not when its beats land
lint_off -rule UNUSEDSIGNAL -file "*/bnp_opbuf.sv" -match "*req_head*"
// ABORT is the register's name in the specification
lint_off -rule SYMRSVDWORD -file "*/bnp_ctrl_if.sv" -match "*abort*"
