-f rtl/common.f
-f rtl/ptable.f
dv/unit/ptable/tsy_ptable_cover.sv
dv/unit/ptable/tb_ptable.sv
dv/unit/ptable/tb_ptable_props.sv
dv/unit/ptable/tb_ptable_bind.sv
