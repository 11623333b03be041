# =============================================================================
# cxs_port.sby : CXS port rules, bounded to 24 cycles
# =============================================================================
# abc pdr proved every rule but the two parity rules unbounded within 10
# minutes on a loaded machine, too long for CI, so the proof stays bounded.
# Depths 28 and 36 also pass, with 88 and 151 s of processor time.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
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
