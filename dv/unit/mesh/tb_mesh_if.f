-f rtl/common.f
-f rtl/mesh_if.f
dv/unit/mesh/tsy_mesh_if_cover.sv
dv/unit/mesh/tb_mesh_if.sv
