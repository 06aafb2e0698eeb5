# Dealt order of the two row engines, by k-induction at the proof size. Task merge
# proves that the state manager's column merge hands on the columns of each step in
# unit order, phase after phase, under engines that present their own units in order.
# Task deal proves that the state manager's prefetch hands record c of each step to
# engine c mod 2, in cell order and oldest step first, and that a step dealt with
# nothing of it left inside has handed over every record. The proof size has one chunk
# per record, so the chunk order is checked only by the bound checker in simulation.
# The cover tasks show that each harness reaches the behaviour its property is about.
[tasks]
merge prove
merge_cover cover merge
deal prove
deal_cover cover deal

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
merge: read_slang -D BNP_FORMAL --top engine_order_merge_top bnp_pkg.sv bnp_step_if.sv bnp_col_if.sv bnp_step_queue.sv bnp_state_merge.sv bnp_state_merge_formal.sv merge_top.sv
merge: prep -top engine_order_merge_top
deal: read_slang -D BNP_FORMAL --top engine_order_deal_top bnp_pkg.sv bnp_step_if.sv bnp_dma_rd_if.sv bnp_cstate_if.sv bnp_ram_1p.sv bnp_step_queue.sv bnp_state_prefetch.sv bnp_state_deal_formal.sv deal_top.sv
deal: prep -top engine_order_deal_top
deal: flatten
# The ring's beat counts are free, so a record may be served whenever the ring could hold
# it, and the ring and buffer data are free.
deal: cutpoint engine_order_deal_top/w:u_prefetch.slot_buffered
deal: cutpoint engine_order_deal_top/c:u_prefetch.g_bank*
deal: opt_clean

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_step_if.sv
../../../rtl/bnp_col_if.sv
../../../rtl/bnp_dma_rd_if.sv
../../../rtl/bnp_cstate_if.sv
../../../rtl/bnp_ram_1p.sv
../../../rtl/bnp_step_queue.sv
../../../rtl/bnp_state_merge.sv
../../../rtl/bnp_state_merge_formal.sv
../../../rtl/bnp_state_prefetch.sv
../../../rtl/bnp_state_deal_formal.sv
merge_top.sv
deal_top.sv
