// =============================================================================
// tb_link_plane.vlt : Verilator build of the eight-agent link plane
// =============================================================================

`verilator_config

// One link agent model is built and shared by all eight instances. The
// block must have no parameters, since a parameterized one is flattened
// without a warning.
hier_block -module "link_plane_agent"

// Tasks marked no_inline_task are built as functions of their own instead
// of being expanded at every call. They use the testbench's variables, which
// the simulator accepts under this warning.
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/*"
