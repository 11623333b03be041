-f rtl/scb.f
+incdir+dv/plane/model
+incdir+dv/plane/common
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/plane/model/plane_pkg.sv
dv/plane/model/plane_mesh_if.sv
dv/link/plane/link_plane_pkg.sv
dv/link/plane/link_model.sv
dv/plane/top/plane_scb.sv
dv/plane/top/plane_bridge.sv
dv/plane/errors/absent_peer.sv
dv/plane/errors/tb_plane_errors.sv
