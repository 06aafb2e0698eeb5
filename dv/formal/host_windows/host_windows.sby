# Window registers of the host interface, by k-induction at the proof size
[tasks]
prove: default
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
multiclock off

[engines]
# bitwuzla closes the induction step in about a third of the time yices takes
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Processes are lowered without ROMs. The decode case table as a ROM would have its
# contents free in the induction step, as memory init values hold only at step 0.
read_slang --no-proc -D BNP_FORMAL --top host_windows_top bnp_pkg.sv bnp_host_pkg.sv bnp_cfg_if.sv bnp_ring_if.sv bnp_cpl_if.sv bnp_dma_wr_if.sv bnp_reg_if.sv bnp_ctrl_if.sv bnp_cnt_if.sv bnp_host_fifo.sv bnp_host_axil.sv bnp_host_decode.sv bnp_host_regs.sv bnp_host_cpl.sv bnp_host_if.sv bnp_host_window_pkg.sv bnp_host_window_model.sv host_windows_check.sv host_windows_top.sv
proc -norom
prep -top host_windows_top

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_host_pkg.sv
../../../rtl/bnp_cfg_if.sv
../../../rtl/bnp_ring_if.sv
../../../rtl/bnp_cpl_if.sv
../../../rtl/bnp_dma_wr_if.sv
../../../rtl/bnp_reg_if.sv
../../../rtl/bnp_ctrl_if.sv
../../../rtl/bnp_cnt_if.sv
../../../rtl/bnp_host_fifo.sv
../../../rtl/bnp_host_axil.sv
../../../rtl/bnp_host_decode.sv
../../../rtl/bnp_host_regs.sv
../../../rtl/bnp_host_cpl.sv
../../../rtl/bnp_host_if.sv
../../../rtl/bnp_host_window_pkg.sv
../../../rtl/bnp_host_window_model.sv
host_windows_check.sv
host_windows_top.sv
