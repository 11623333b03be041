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
-f rtl/tracker.f
-f rtl/engine.f
-f rtl/arrival.f
rtl/tsy_scb_merge.sv
rtl/tsy_scb.sv
