-f rtl/common.f
-f rtl/cxs_port.f
dv/unit/cxs/tb_cxs_delay.sv
dv/unit/cxs/tb_cxs_monitor.sv
dv/unit/cxs/tb_cxs_link.sv
dv/unit/cxs/tb_cxs_props.sv
dv/unit/cxs/tb_cxs_bind.sv
