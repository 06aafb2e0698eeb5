rtl/bnp_pkg.sv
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
