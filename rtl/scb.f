-f rtl/common.f
-f rtl/cxs_port.f
-f rtl/flit_packer.f
-f rtl/rx_buffer.f
-f rtl/router.f
rtl/link/tsy_link_agent.sv
-f rtl/mesh_if.f
-f rtl/tcache.f
rtl/coh/hfilter/tsy_hfilter_pkg.sv
rtl/coh/hfilter/tsy_hfilter.sv
-f rtl/ptable.f
-f rtl/ctrl.f
rtl/coh/common/tsy_coh_pkg.sv
rtl/coh/tracker/tsy_trk_miss_pkg.sv
rtl/coh/tracker/tsy_trk_home_pkg.sv
rtl/coh/tracker/tsy_trk_miss_pick.sv
rtl/coh/tracker/tsy_trk_miss_merge.sv
rtl/coh/tracker/tsy_trk_miss_entry.sv
rtl/coh/tracker/tsy_trk_miss_collect.sv
rtl/coh/tracker/tsy_trk_miss_copies.sv
rtl/coh/tracker/tsy_trk_miss.sv
rtl/coh/tracker/tsy_trk_home_entry.sv
rtl/coh/tracker/tsy_trk_home.sv
rtl/coh/tracker/tsy_req_tracker.sv
-f rtl/engine.f
-f rtl/arrival.f
rtl/tsy_scb_merge.sv
rtl/tsy_scb.sv
