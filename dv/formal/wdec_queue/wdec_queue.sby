# Group queue of one row engine at a depth of eight, by k-induction. Every group an
# engine takes is the next one its step wrote, none of a step that stopped a cycle
# earlier, and the queue holds a group of every live step that has groups left to go
# out, so nothing is lost, duplicated or reordered, and a stopped step leaves at once.
# The queue does not look into a group, so groups that carry only their step and place
# stand for any contents. The proof also checks that neither bank is read at the address
# written in the same cycle, which the RAM wrapper leaves undefined.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D BNP_FORMAL --top wdec_queue_top bnp_pkg.sv bnp_wgrp_if.sv bnp_ram_1r1w.sv bnp_wdec_queue.sv wdec_queue_top.sv
prep -top wdec_queue_top

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_wgrp_if.sv
../../../rtl/bnp_ram_1r1w.sv
../../../rtl/bnp_wdec_queue.sv
wdec_queue_top.sv
