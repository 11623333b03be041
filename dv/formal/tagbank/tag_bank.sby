# =============================================================================
# tag_bank.sby : tag bank line order and way binding, bounded
# =============================================================================
# Two sets, two ways, two requesters, in the token cache form and in the home
# filter form with token returns. Bounded at 16 cycles: the first operation
# completes in cycle 9, and a replayed one in cycle 15. PDR did not close the
# proof within three minutes, and each cycle past 16 took minutes.

[tasks]
bmc tc bmc_mode
cover tc cover_mode
return_bmc hf bmc_mode
return_cover hf cover_mode

[options]
bmc_mode: mode bmc
bmc_mode: depth 16
cover_mode: mode cover
cover_mode: depth 16
multiclock off

[engines]
smtbmc yices

[script]
tc: read_slang -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank_select.sv tsy_tag_bank_action.sv tsy_tag_bank.sv tb_tag_bank_check.sv fv_tag_bank.sv --top fv_tag_bank
hf: read_slang -D FV_HOME_FILTER -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1rw.sv tsy_tag_pkg.sv tsy_tag_issue.sv tsy_tag_bank_select.sv tsy_tag_bank_action.sv tsy_tag_bank.sv tb_tag_bank_check.sv fv_tag_bank.sv --top fv_tag_bank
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
