# =============================================================================
# tag_bank_double_upset.sby : tag bank line order under two-bit read upsets
# =============================================================================
# Known to fail at cycle 15. A two-bit upset of a way makes its raw compare
# hit, and the single-way write in stage 5 to that way then clears both the
# hit and the uncorrected flag in stage 4. The set is not fenced, and the true
# hit in the other way is lost.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 16
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FV_DOUBLE_UPSET -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank.sv fv_tag_bank.sv --top fv_tag_bank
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
