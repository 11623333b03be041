rtl/coh/tracker/tsy_trk_miss_pkg.sv
rtl/coh/tracker/tsy_trk_home_pkg.sv
rtl/coh/tracker/tsy_trk_miss_pick.sv
rtl/coh/tracker/tsy_trk_miss_prepick.sv
rtl/coh/tracker/tsy_trk_miss_merge.sv
rtl/coh/tracker/tsy_trk_miss_entry.sv
rtl/coh/tracker/tsy_trk_miss_collect.sv
rtl/coh/tracker/tsy_trk_miss_copies.sv
rtl/coh/tracker/tsy_trk_miss_evict.sv
rtl/coh/tracker/tsy_trk_miss_persist.sv
rtl/coh/tracker/tsy_trk_miss_grant.sv
rtl/coh/tracker/tsy_trk_miss_acquire.sv
rtl/coh/tracker/tsy_trk_miss_intake.sv
rtl/coh/tracker/tsy_trk_miss.sv
rtl/coh/tracker/tsy_trk_home_persist.sv
rtl/coh/tracker/tsy_trk_home_entry.sv
rtl/coh/tracker/tsy_trk_home_ask.sv
rtl/coh/tracker/tsy_trk_home_table.sv
rtl/coh/tracker/tsy_trk_home_out.sv
rtl/coh/tracker/tsy_trk_home.sv
rtl/coh/tracker/tsy_req_tracker.sv
