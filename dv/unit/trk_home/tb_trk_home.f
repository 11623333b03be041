-f rtl/common.f
-f rtl/hfilter.f
rtl/mesh/tsy_mesh_pkg.sv
rtl/coh/common/tsy_coh_pkg.sv
rtl/coh/ptable/tsy_ptable_pkg.sv
rtl/coh/tracker/tsy_trk_home_pkg.sv
rtl/coh/tracker/tsy_trk_home_persist.sv
rtl/coh/tracker/tsy_trk_home_entry.sv
rtl/coh/tracker/tsy_trk_home_ask.sv
rtl/coh/tracker/tsy_trk_home_table.sv
rtl/coh/tracker/tsy_trk_home_out.sv
rtl/coh/tracker/tsy_trk_home.sv
dv/unit/trk_home/tsy_trk_home_cover.sv
dv/unit/trk_home/tb_trk_home.sv
