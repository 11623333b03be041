-f rtl/common.f
rtl/tsy_scb_merge.sv
dv/unit/scb/tb_scb_wb_merge.sv
