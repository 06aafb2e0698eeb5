`verilator_config
// The bench and its models are classes of their own apart from the design, so that
// dv/tb/build_top can compile tb_top at another gcc level
no_inline -module "tb_top"
no_inline -module "bnp_top"
no_inline -module "bnp_axi_mem"
no_inline -module "bnp_axil_master"
no_inline -module "bnp_irq_mon"
no_inline -module "bnp_top_cov"
