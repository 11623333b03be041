-f rtl/scb.f
+incdir+dv/plane/model
+incdir+dv/plane/common
+incdir+dv/plane/top
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/plane/model/plane_pkg.sv
dv/plane/model/plane_mesh_if.sv
dv/link/plane/link_plane_pkg.sv
dv/link/plane/link_model.sv
dv/link/plane/cxs_monitor.sv
dv/plane/top/plane_scb.sv
dv/plane/top/plane_bridge.sv
dv/plane/top/tb_plane_top.sv
