-f rtl/common.f
-f rtl/tcache.f
rtl/coh/hfilter/tsy_hfilter_pkg.sv
rtl/coh/hfilter/tsy_hfilter.sv
rtl/mesh/tsy_mesh_pkg.sv
rtl/coh/ptable/tsy_ptable_pkg.sv
rtl/coh/common/tsy_coh_pkg.sv
rtl/coh/engine/tsy_req_engine_pkg.sv
rtl/coh/engine/tsy_req_engine_pick.sv
rtl/coh/engine/tsy_req_engine_queue.sv
rtl/coh/engine/tsy_req_engine_check.sv
rtl/coh/engine/tsy_req_engine_intake.sv
rtl/coh/engine/tsy_req_engine_entry.sv
rtl/coh/engine/tsy_req_engine_entries.sv
rtl/coh/engine/tsy_req_engine_tc_answer.sv
rtl/coh/engine/tsy_req_engine_answers.sv
rtl/coh/engine/tsy_req_engine_forward.sv
rtl/coh/engine/tsy_req_engine_set_wait.sv
rtl/coh/engine/tsy_req_engine_data.sv
rtl/coh/engine/tsy_req_engine_mesh.sv
rtl/coh/engine/tsy_req_engine.sv
dv/unit/engine/tsy_req_engine_cover.sv
dv/unit/engine/tb_req_engine.sv
