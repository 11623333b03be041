// =============================================================================
// tb_req_engine.vlt : Verilator build of the request engine testbench
// =============================================================================

`verilator_config

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/engine/tb_req_engine.sv"
