-f rtl/common.f
-f rtl/tcache.f
rtl/coh/hfilter/tsy_hfilter_pkg.sv
rtl/coh/hfilter/tsy_hfilter.sv
rtl/mesh/tsy_mesh_pkg.sv
rtl/coh/ptable/tsy_ptable_pkg.sv
rtl/coh/common/tsy_coh_pkg.sv
-f rtl/engine.f
dv/unit/engine/tb_req_engine.sv
