-f rtl/common.f
rtl/ctrl/tsy_ctrl_pkg.sv
rtl/mesh/tsy_mesh_pkg.sv
-f rtl/hfilter.f
rtl/coh/tcache/tsy_tcache_pkg.sv
rtl/coh/tcache/tsy_tcache.sv
rtl/coh/ptable/tsy_ptable_pkg.sv
rtl/coh/common/tsy_coh_pkg.sv
-f rtl/arrival.f
dv/unit/arrival/tsy_token_arrival_cover.sv
dv/unit/arrival/tb_arrival.sv
