-f rtl/scb.f
dv/unit/scb/tb_scb_smoke.sv
