# Wavefront rule of the tenant scheduler, by k-induction at the proof size
[tasks]
prove: default
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 32
multiclock off
# Cover traces go to VCD through Yosys sim from the witness file. Dumping the VCD from
# the solver took over ten minutes per trace on this harness.
vcd_sim on

[engines]
prove: smtbmc bitwuzla
# boolector reaches the cover points in about half the time bitwuzla takes
cover: smtbmc boolector

[script]
read_slang -D BNP_FORMAL --top tb_sched_formal bnp_pkg.sv bnp_step_if.sv bnp_job_if.sv bnp_cpl_if.sv bnp_desc_if.sv bnp_dmactl_if.sv bnp_ctrl_if.sv bnp_cnt_if.sv bnp_cfg_if.sv bnp_ram_1r1w.sv bnp_sched_board.sv bnp_sched_fair.sv bnp_sched_step.sv bnp_sched_wait.sv bnp_sched.sv bnp_sched_formal.sv tb_sched_formal.sv
prep -top tb_sched_formal
chformal -remove c:*.wait_*

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_step_if.sv
../../../rtl/bnp_job_if.sv
../../../rtl/bnp_cpl_if.sv
../../../rtl/bnp_desc_if.sv
../../../rtl/bnp_dmactl_if.sv
../../../rtl/bnp_ctrl_if.sv
../../../rtl/bnp_cnt_if.sv
../../../rtl/bnp_cfg_if.sv
../../../rtl/bnp_ram_1r1w.sv
../../../rtl/bnp_sched_board.sv
../../../rtl/bnp_sched_fair.sv
../../../rtl/bnp_sched_step.sv
../../../rtl/bnp_sched_wait.sv
../../../rtl/bnp_sched.sv
../../../rtl/bnp_sched_formal.sv
../tb_sched_formal.sv
