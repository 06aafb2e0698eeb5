rtl/bnp_step_queue_sva.sv
rtl/bnp_opbuf_sva.sv
rtl/bnp_state_sva.sv
rtl/bnp_state_merge_sva.sv
rtl/bnp_act_sva.sv
rtl/bnp_cell_sva.sv
rtl/bnp_cell_skid_sva.sv
rtl/bnp_job_fetch_sva.sv
rtl/bnp_wdec_sva.sv
rtl/bnp_wdec_rows_sva.sv
rtl/bnp_wdec_queue_sva.sv
rtl/bnp_mac_sva.sv
rtl/bnp_mac_rows_sva.sv
rtl/bnp_dma_window_pkg.sv
rtl/bnp_dma_split_sva.sv
rtl/bnp_dma_sva.sv
rtl/bnp_dma_fifo_sva.sv
rtl/bnp_dma_rdport_sva.sv
rtl/bnp_dma_wrport_sva.sv
rtl/bnp_dma_wfeed_sva.sv
rtl/bnp_dma_firewall_sva.sv
rtl/bnp_dma_rr_sva.sv
rtl/bnp_host_window_pkg.sv
rtl/bnp_host_window_model.sv
rtl/bnp_host_if_sva.sv
rtl/bnp_contain_sva.sv
rtl/bnp_host_fifo_sva.sv
rtl/bnp_sched_sva.sv
