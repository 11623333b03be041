+incdir+dv/unit/scb
rtl/pkg/tsy_pkg.sv
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/link/plane/link_plane_pkg.sv
dv/unit/scb/scb_peer_pkg.sv
dv/unit/scb/scb_link_peer.sv
dv/unit/scb/tb_scb_smoke.sv
syn/ramcheck/fakeram_32x46.sv
syn/ramcheck/fakeram7_128x64.sv
syn/ramcheck/fakeram7_256x32.sv
syn/ramcheck/fakeregfile_128x64.sv
syn/pnr/scb_known.sv
