// =============================================================================
// tb_tcache_full.vlt : Verilator build of the token cache testbench
// =============================================================================

`verilator_config

// Tasks and functions marked no_inline_task are built as functions of their
// own instead of being expanded at every call. They use the testbench's
// variables, which the simulator accepts under this warning.
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/tcache/tb_tag_bank_check.sv"
coverage_off -file "dv/unit/tcache/tb_tag_env.sv"
coverage_off -file "dv/unit/tcache/tb_tcache_full.sv"
