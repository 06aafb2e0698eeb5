`verilator_config
// Interface modports list every signal, and not every user reads every field
lint_off -rule UNUSEDSIGNAL -file "*/bnp_*_if.sv"
