-f rtl/common.f
-f rtl/ctrl.f
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/unit/ctrl/tb_ctrl_linkup.sv
