# =============================================================================
# tag_bank_double_upset.sby : tag bank line order under two-bit read upsets
# =============================================================================
# Each read may flip up to two bits of a way, so that a way's raw compare can
# match another line while a stage-5 write of that way is bypassed to it.
# Bounded at 16 cycles, since the lost hit is first answered in cycle 15.
# Bitwuzla took 53 processor seconds where yices took 531.

[tasks]
bmc tc
return_bmc hf

[options]
mode bmc
depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
tc: read_slang -D FV_DOUBLE_UPSET -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank_select.sv tsy_tag_bank_action.sv tsy_tag_bank.sv tb_tag_bank_check.sv fv_tag_bank.sv --top fv_tag_bank
hf: read_slang -D FV_DOUBLE_UPSET -D FV_HOME_FILTER -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank_select.sv tsy_tag_bank_action.sv tsy_tag_bank.sv tb_tag_bank_check.sv fv_tag_bank.sv --top fv_tag_bank
prep -top fv_tag_bank

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/common/tsy_secded_pkg.sv
../../../rtl/common/tsy_fifo.sv
../../../rtl/common/tsy_rr_arb.sv
../../../rtl/common/tsy_secded_enc.sv
../../../rtl/common/tsy_secded_dec.sv
../../../rtl/coh/common/tsy_tag_pkg.sv
../../../rtl/coh/common/tsy_tag_issue.sv
../../../rtl/coh/common/tsy_tag_bank_select.sv
../../../rtl/coh/common/tsy_tag_bank_action.sv
../../../rtl/coh/common/tsy_tag_bank.sv
../../unit/tcache/tb_tag_bank_check.sv
fv_ram_1rw.sv
fv_tag_bank.sv
