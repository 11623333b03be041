// =============================================================================
// tb_plane_top.vlt : Verilator build of the eight-bridge plane
// =============================================================================

`verilator_config

// One bridge model is built and shared by all eight instances, because the
// flat build ran out of memory in its front end. The block must have no
// parameters, since a parameterized one is flattened without a warning.
hier_block -module "plane_scb"

// Coverage is counted on the RTL only
coverage_off -file "dv/*"

// Test tasks marked no_inline_task are built as functions of their own,
// because expanded in place they made one C++ function too large to compile
// in reasonable time. They use the testbench's variables, which the
// simulator accepts under this warning.
lint_off -rule IMPURE
