-f rtl/scb.f
+incdir+dv/unit/scb
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/link/plane/link_plane_pkg.sv
dv/unit/scb/scb_peer_pkg.sv
dv/unit/scb/scb_link_peer.sv
dv/unit/scb/tb_scb_smoke.sv
