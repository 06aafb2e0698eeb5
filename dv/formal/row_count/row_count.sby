# The proof is cut in two at the weight group interface (bnp_wgrp_if). Task wdec proves
# that bnp_wdec keeps the rules of row_count_groups.sv on each engine's group stream for
# every group the engine's MAC array takes, whatever its ready does. The decoder half is
# one induction split into four tasks in the same way as the MAC array half below: task
# wdec asserts the rules, and wdec_walk0, wdec_walk1 and wdec_state each one part of its
# invariants (PART in row_count_wdec_top.sv), so the decoder half is proved only when
# all four pass. In this half the group queues are cut to a depth of eight. Task
# wdec_bmc checks the rules and every invariant from reset to a bounded depth, which is
# no proof. The mac tasks assume exactly those rules, through the
# same module, and check the row counts and row order of bnp_mac. Neither half assumes
# anything of the other unit beyond these rules, and each has its own invariants. The
# cover tasks show that both halves reach a step reported OK.
#
# The MAC array half is one induction split into nine tasks. Task mac asserts the
# property (row_count_rows.sv), and each mac_<part> task one part of the harness
# invariants (PART in row_count_mac_top.sv). Every task assumes the harness parts it
# does not assert as they stood a cycle earlier, so the MAC array half is proved only
# when all nine pass. The cover task runs with the assumptions of task mac. The mac
# tasks prove the array as row engine 0, and the mac_engine1 tasks the same again as
# row engine 1, which has no unit of a phase with a single one.
[tasks]
wdec prove
wdec_walk0 prove wdec wdec_part
wdec_walk1 prove wdec wdec_part
wdec_state prove wdec wdec_part
mac prove
mac_queue prove mac lemma
mac_slots prove mac lemma
mac_final prove mac lemma
mac_runs prove mac lemma
mac_row_chain prove mac lemma
mac_group_chain prove mac lemma
mac_stages prove mac lemma
mac_pipe prove mac lemma
mac_engine1 prove mac
mac_engine1_queue prove mac lemma
mac_engine1_slots prove mac lemma
mac_engine1_final prove mac lemma
mac_engine1_runs prove mac lemma
mac_engine1_row_chain prove mac lemma
mac_engine1_group_chain prove mac lemma
mac_engine1_stages prove mac lemma
mac_engine1_pipe prove mac lemma
wdec_bmc bmc wdec
wdec_cover cover wdec
mac_cover cover mac
mac_engine1_cover cover mac

[options]
prove: mode prove
prove: depth 1
cover: mode cover
bmc: mode bmc
wdec_bmc: depth 10
mac_cover: depth 16
mac_engine1_cover: depth 16
# The decoder registers its beat inputs and passes groups through its group queues, so
# its first projection row ends a few cycles later than the array's.
wdec_cover: depth 24

[engines]
# boolector reaches the decoder cover points in under a quarter of the time bitwuzla takes
wdec_cover: smtbmc boolector
~wdec_cover: smtbmc bitwuzla

[script]
--pycode-begin--
# PART follows row_count_pkg.sv, and the cover tasks take part 1 with task mac.
parts = ["mac", "mac_queue", "mac_slots", "mac_final", "mac_runs", "mac_row_chain",
         "mac_group_chain", "mac_stages", "mac_pipe"]
name = task or ""
wdec_parts = {"wdec": 1, "wdec_walk0": 2, "wdec_walk1": 3, "wdec_state": 4, "wdec_bmc": 0, "wdec_cover": 0}
output("wdec: read_slang -D BNP_FORMAL -G PART=%d --top row_count_wdec_top bnp_pkg.sv bnp_step_if.sv bnp_dma_rd_if.sv bnp_wgrp_if.sv bnp_ram_1p.sv bnp_ram_1r1w.sv bnp_step_queue.sv bnp_wdec_pkg.sv bnp_wdec_req.sv bnp_wdec_unpack.sv bnp_wdec_queue.sv bnp_wdec.sv row_count_pkg.sv row_count_env.sv row_count_groups.sv row_count_wdec_top.sv" % wdec_parts.get(name, 1))
engine = 1 if name.startswith("mac_engine1") else 0
base = name.replace("mac_engine1", "mac")
part = parts.index(base) + 1 if base in parts else 1
output("mac: read_slang -D BNP_FORMAL -G PART=%d -G ENGINE=%d --top row_count_mac_top bnp_pkg.sv bnp_step_if.sv bnp_wgrp_if.sv bnp_opread_if.sv bnp_row_if.sv bnp_step_queue.sv bnp_mac_tree.sv bnp_mac_stream.sv bnp_mac.sv row_count_pkg.sv row_count_env.sv row_count_groups.sv row_count_rows.sv row_count_mac_top.sv" % (part, engine))
--pycode-end--
wdec: prep -top row_count_wdec_top
mac: prep -top row_count_mac_top
flatten
# The request issuers, the weight RAM and the bias RAM get free outputs, so which beat is kept or
# faulted and what a buffered beat holds are left free. The group check result is free
# as well, because a beat's contents are free anyway. The stream multipliers give free
# sums.
wdec: cutpoint row_count_wdec_top/c:u_wdec.u_wgt_req.* row_count_wdec_top/c:u_wdec.u_bias_req.*
wdec: cutpoint row_count_wdec_top/c:u_wdec.g_bank* row_count_wdec_top/c:u_wdec.u_bias_ram.*
wdec: cutpoint row_count_wdec_top/w:u_wdec.u_unpack.chk_bad
# The MAC array's sums, biases, weights and offsets are free, so only the valid, row
# end, tag and count logic of the array is left in the mac cone.
mac: cutpoint row_count_mac_top/c:*u_mac.g_stream* row_count_mac_top/c:*u_mac.read_weight*
mac: cutpoint row_count_mac_top/c:*u_mac.acc_keep row_count_mac_top/c:*u_mac.acc_add_*
mac: cutpoint row_count_mac_top/c:*u_mac.s0.weight* row_count_mac_top/c:*u_mac.spare.weight*
mac: cutpoint row_count_mac_top/c:*u_mac.s0.offset* row_count_mac_top/c:*u_mac.spare.offset*
mac: cutpoint row_count_mac_top/c:*u_mac.s0.bias_* row_count_mac_top/c:*u_mac.spare.bias_*
mac: cutpoint row_count_mac_top/c:*u_mac.stage*.bias_* row_count_mac_top/c:*u_mac.bias_?
mac: cutpoint row_count_mac_top/c:*u_mac.hold.acc_* row_count_mac_top/c:*u_mac.skid_sums*
mac: memory_map
# The invariant parts are proved without the property.
lemma: chformal -assert -remove row_count_mac_top/c:u_rows.*
wdec_part: chformal -assert -remove row_count_wdec_top/c:g_rules*
opt_clean

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_step_if.sv
../../../rtl/bnp_dma_rd_if.sv
../../../rtl/bnp_wgrp_if.sv
../../../rtl/bnp_opread_if.sv
../../../rtl/bnp_row_if.sv
../../../rtl/bnp_ram_1p.sv
../../../rtl/bnp_ram_1r1w.sv
../../../rtl/bnp_step_queue.sv
../../../rtl/bnp_wdec_pkg.sv
../../../rtl/bnp_wdec_req.sv
../../../rtl/bnp_wdec_unpack.sv
../../../rtl/bnp_wdec_queue.sv
../../../rtl/bnp_wdec.sv
../../../rtl/bnp_mac_tree.sv
../../../rtl/bnp_mac_stream.sv
../../../rtl/bnp_mac.sv
row_count_pkg.sv
row_count_env.sv
row_count_groups.sv
row_count_rows.sv
row_count_wdec_top.sv
row_count_mac_top.sv
