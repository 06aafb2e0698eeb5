rtl/bnp_pkg.sv
rtl/bnp_host_pkg.sv
rtl/bnp_fetch_pkg.sv
rtl/bnp_step_if.sv
rtl/bnp_dma_rd_if.sv
rtl/bnp_dma_wr_if.sv
rtl/bnp_wgrp_if.sv
rtl/bnp_opread_if.sv
rtl/bnp_row_if.sv
rtl/bnp_gate_if.sv
rtl/bnp_cstate_if.sv
rtl/bnp_col_if.sv
rtl/bnp_mwr_if.sv
rtl/bnp_reg_if.sv
rtl/bnp_cfg_if.sv
rtl/bnp_ring_if.sv
rtl/bnp_job_if.sv
rtl/bnp_cpl_if.sv
rtl/bnp_desc_if.sv
rtl/bnp_dmactl_if.sv
rtl/bnp_ctrl_if.sv
rtl/bnp_cnt_if.sv
rtl/bnp_ram_1p.sv
rtl/bnp_ram_1r1w.sv
rtl/bnp_step_queue.sv
rtl/bnp_opbuf.sv
rtl/bnp_state.sv
rtl/bnp_state_prefetch.sv
rtl/bnp_state_issue.sv
rtl/bnp_state_writer.sv
rtl/bnp_state_merge.sv
rtl/bnp_act_pkg.sv
rtl/bnp_act_table.sv
rtl/bnp_act_fn.sv
rtl/bnp_act_rq.sv
rtl/bnp_act_rscale.sv
rtl/bnp_act_lane.sv
rtl/bnp_act.sv
rtl/bnp_cell_skid.sv
rtl/bnp_cell.sv
rtl/bnp_fetch_arb.sv
rtl/bnp_fetch_check.sv
rtl/bnp_fetch_layer.sv
rtl/bnp_fetch_table.sv
rtl/bnp_job_fetch.sv
rtl/bnp_wdec_pkg.sv
rtl/bnp_wdec_req.sv
rtl/bnp_wdec_unpack.sv
rtl/bnp_wdec_queue.sv
rtl/bnp_wdec.sv
rtl/bnp_mac_tree.sv
rtl/bnp_mac_stream.sv
rtl/bnp_mac.sv
rtl/bnp_dma_fifo.sv
rtl/bnp_dma_rr.sv
rtl/bnp_dma_split.sv
rtl/bnp_dma_firewall.sv
rtl/bnp_dma_rdport.sv
rtl/bnp_dma_wrport.sv
rtl/bnp_dma_wfeed.sv
rtl/bnp_dma_bus.sv
rtl/bnp_dma_issue.sv
rtl/bnp_dma_bucket.sv
rtl/bnp_dma_busy.sv
rtl/bnp_dma.sv
rtl/bnp_host_fifo.sv
rtl/bnp_host_axil.sv
rtl/bnp_host_decode.sv
rtl/bnp_host_regs.sv
rtl/bnp_host_cpl.sv
rtl/bnp_host_if.sv
rtl/bnp_contain.sv
rtl/bnp_sched_board.sv
rtl/bnp_sched_fair.sv
rtl/bnp_sched_step.sv
rtl/bnp_sched_wait.sv
rtl/bnp_sched.sv
rtl/bnp_top.sv
