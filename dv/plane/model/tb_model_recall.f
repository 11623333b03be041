-f rtl/common.f
+incdir+dv/plane/model
dv/plane/model/plane_pkg.sv
dv/plane/model/plane_mesh_if.sv
dv/plane/model/tb_model_recall.sv
