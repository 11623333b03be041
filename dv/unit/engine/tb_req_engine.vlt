// =============================================================================
// tb_req_engine.vlt : Verilator build of the request engine testbench
// =============================================================================

`verilator_config

// Tasks and functions marked no_inline_task use the testbench's variables,
// which the simulator accepts under this warning
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/engine/tb_req_engine.sv"
