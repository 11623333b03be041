-f rtl/scb.f
dv/plane/top/plane_scb.sv
