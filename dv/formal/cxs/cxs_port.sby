# =============================================================================
# cxs_port.sby : bounded proof of the CXS port rules
# =============================================================================
# Run from this folder: sby -f cxs_port.sby (tasks bmc and cover).

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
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
