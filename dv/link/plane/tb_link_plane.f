-f rtl/tsy_link_agent.f
+incdir+dv/plane/common
dv/link/plane/link_plane_pkg.sv
dv/link/plane/link_model.sv
dv/link/plane/cxs_monitor.sv
dv/link/plane/link_plane_agent.sv
dv/link/plane/tb_link_plane.sv
