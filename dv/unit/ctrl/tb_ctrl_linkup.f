-f rtl/common.f
-f rtl/ctrl.f
dv/unit/ctrl/tsy_scb_regs_dpi.c
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/unit/ctrl/tb_ctrl_linkup.sv
