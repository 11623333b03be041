-f rtl/common.f
-f rtl/ptable.f
dv/unit/ptable/tb_ptable.sv
