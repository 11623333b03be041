// =============================================================================
// tb_req_tracker.vlt : Verilator build of the request tracker testbench
// =============================================================================

`verilator_config

// Tasks marked no_inline_task are built as functions of their own instead
// of being expanded at every call. They use the testbench's variables, which
// the simulator accepts under this warning.
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/tracker/tb_req_tracker.f"
coverage_off -file "dv/unit/tracker/tb_req_tracker.sv"
coverage_off -file "dv/unit/tracker/tb_req_tracker.vlt"
coverage_off -file "dv/unit/tracker/tb_req_tracker_cases.svh"
