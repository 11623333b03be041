-f rtl/common.f
-f rtl/mesh_if.f
dv/unit/mesh/tb_mesh_if.sv
