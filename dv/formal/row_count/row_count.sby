[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D BNP_FORMAL --top row_count_top bnp_pkg.sv bnp_step_if.sv bnp_dma_rd_if.sv bnp_wgrp_if.sv bnp_opread_if.sv bnp_row_if.sv bnp_ram_1p.sv bnp_step_queue.sv bnp_wdec_pkg.sv bnp_wdec_req.sv bnp_wdec_unpack.sv bnp_wdec.sv bnp_mac_tree.sv bnp_mac_stream.sv bnp_mac.sv row_count_env.sv row_count_check.sv row_count_aux.sv row_count_top.sv
prep -top row_count_top
flatten
# The request issuers, the weight RAM and the stream multipliers get free outputs, so
# which beat is kept or faulted, what a buffered beat holds and every sum are left free,
# more than the real units can do.
cutpoint row_count_top/c:u_wdec.u_wgt_req.* row_count_top/c:u_wdec.u_bias_req.*
cutpoint row_count_top/c:u_wdec.g_bank* row_count_top/c:u_mac.g_stream*
opt_clean

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_step_if.sv
../../../rtl/bnp_dma_rd_if.sv
../../../rtl/bnp_wgrp_if.sv
../../../rtl/bnp_opread_if.sv
../../../rtl/bnp_row_if.sv
../../../rtl/bnp_ram_1p.sv
../../../rtl/bnp_step_queue.sv
../../../rtl/bnp_wdec_pkg.sv
../../../rtl/bnp_wdec_req.sv
../../../rtl/bnp_wdec_unpack.sv
../../../rtl/bnp_wdec.sv
../../../rtl/bnp_mac_tree.sv
../../../rtl/bnp_mac_stream.sv
../../../rtl/bnp_mac.sv
row_count_env.sv
row_count_check.sv
row_count_aux.sv
row_count_top.sv
