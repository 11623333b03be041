// =============================================================================
// tb_mesh_if.vlt : Verilator build of the mesh interface testbench
// =============================================================================

`verilator_config

// Tasks marked no_inline_task are built as functions of their own instead
// of being expanded at every call. They use the testbench's variables, which
// the simulator accepts under this warning.
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/mesh/tb_mesh_if.sv"
