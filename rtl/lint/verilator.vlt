// =============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the sizes of every unit, and a shipped build uses only some
lint_off -rule UNUSEDPARAM -file "*tsy_pkg.sv"

// Address hashes take the whole line address and read only some of its bits
lint_off -rule UNUSEDSIGNAL -file "*tsy_pkg.sv" -match "*function variable*addr*"

// The link error bound reads only the counts whose width can exceed their bound
lint_off -rule UNUSEDSIGNAL -file "*tsy_pkg.sv" -match "*function variable*events*"

// Assertions disable on the asynchronous reset, which is counted as a synchronous use
lint_off -rule SYNCASYNCNET

// The stream package holds the index widths of every coherence unit, and a shipped build uses only some
lint_off -rule UNUSEDPARAM -file "*tsy_coh_pkg.sv"
