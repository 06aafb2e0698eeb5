-Idv/tb
-Idv/top
-Idv/top/corner
-Idv/top/formats
dv/tb/bnp_tb_pkg.sv
dv/tb/bnp_ref_model.sv
dv/tb/bnp_axi_mem.sv
dv/tb/bnp_axil_master.sv
dv/tb/bnp_irq_mon.sv
dv/tb/bnp_regs_dpi.c
dv/tb/bnp_top_cov.sv
dv/tb/tb_top.sv
dv/tb/tb_top.vlt
