-f dv/unit/scb/tb_scb_smoke.f
dv/unit/scb/tb_scb_pins.sv
