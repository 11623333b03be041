-f rtl/common.f
dv/unit/common/tb_secded.sv
