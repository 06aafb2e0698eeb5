# Containment of every AXI burst in its tenant's windows, by k-induction
[tasks]
prove: default
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
# bitwuzla closes the induction step in about three minutes, where yices ran past 20 minutes
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D BNP_FORMAL --top dma_window_top bnp_pkg.sv bnp_cfg_if.sv bnp_dmactl_if.sv bnp_cnt_if.sv bnp_dma_rd_if.sv bnp_dma_wr_if.sv bnp_ram_1p.sv bnp_dma_fifo.sv bnp_dma_rr.sv bnp_dma_split.sv bnp_dma_firewall.sv bnp_dma_rdport.sv bnp_dma_wrport.sv bnp_dma_wfeed.sv bnp_dma_bus.sv bnp_dma_issue.sv bnp_dma_bucket.sv bnp_dma_busy.sv bnp_dma.sv bnp_dma_window_pkg.sv dma_window_inside.sv dma_window_fifo.sv dma_window_split.sv dma_window_check.sv dma_window_top.sv
prep -top dma_window_top

[files]
../../../rtl/bnp_pkg.sv
../../../rtl/bnp_cfg_if.sv
../../../rtl/bnp_dmactl_if.sv
../../../rtl/bnp_cnt_if.sv
../../../rtl/bnp_dma_rd_if.sv
../../../rtl/bnp_dma_wr_if.sv
../../../rtl/bnp_ram_1p.sv
../../../rtl/bnp_dma_fifo.sv
../../../rtl/bnp_dma_rr.sv
../../../rtl/bnp_dma_split.sv
../../../rtl/bnp_dma_firewall.sv
../../../rtl/bnp_dma_rdport.sv
../../../rtl/bnp_dma_wrport.sv
../../../rtl/bnp_dma_wfeed.sv
../../../rtl/bnp_dma_bus.sv
../../../rtl/bnp_dma_issue.sv
../../../rtl/bnp_dma_bucket.sv
../../../rtl/bnp_dma_busy.sv
../../../rtl/bnp_dma.sv
../../../rtl/bnp_dma_window_pkg.sv
dma_window_inside.sv
dma_window_fifo.sv
dma_window_split.sv
dma_window_check.sv
dma_window_top.sv
