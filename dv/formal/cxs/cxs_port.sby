# =============================================================================
# cxs_port.sby : CXS port rules, bounded to 28 cycles
# =============================================================================
# abc pdr proved every rule but the two parity rules unbounded within 10
# minutes on a loaded machine, too long for CI, so the proof stays bounded.
# Depth 36 also passes and takes about twice the processor time of depth 28.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 30
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . tsy_pkg.sv tsy_sync.sv tsy_cxs_parity.sv tsy_cxs_tx.sv tsy_cxs_rx.sv tsy_cxs_port.sv fv_cxs_port.sv --top fv_cxs_port
prep -top fv_cxs_port

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_sync.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/cxs/tsy_cxs_parity.sv
../../../rtl/cxs/tsy_cxs_tx.sv
../../../rtl/cxs/tsy_cxs_rx.sv
../../../rtl/cxs/tsy_cxs_port.sv
fv_cxs_port.sv
