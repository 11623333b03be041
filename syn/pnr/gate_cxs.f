-f rtl/common.f
dv/unit/cxs/tb_cxs_delay.sv
dv/unit/cxs/tb_cxs_monitor.sv
dv/unit/cxs/tb_cxs_link.sv
syn/pnr/cxs_port_known.sv
