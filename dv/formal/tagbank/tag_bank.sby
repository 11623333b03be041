# =============================================================================
# tag_bank.sby : tag bank line order and way binding, bounded
# =============================================================================
# Two sets, two ways, two requesters. Bounded at 16 cycles: the first
# operation completes in cycle 9, and a replayed one in cycle 15. PDR did not
# close the proof within three minutes, and each cycle past 16 took minutes.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank.sv fv_tag_bank.sv --top fv_tag_bank
prep -top fv_tag_bank

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/common/tsy_secded_pkg.sv
../../../rtl/common/tsy_fifo.sv
../../../rtl/common/tsy_secded_enc.sv
../../../rtl/common/tsy_secded_dec.sv
../../../rtl/coh/common/tsy_tag_pkg.sv
../../../rtl/coh/common/tsy_tag_issue.sv
../../../rtl/coh/common/tsy_tag_bank.sv
fv_ram_1rw.sv
fv_tag_bank.sv
