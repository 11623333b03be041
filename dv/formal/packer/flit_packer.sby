# =============================================================================
# flit_packer.sby : flit packer framing and peer credits, bounded
# =============================================================================
# Bounded at 9 cycles: the first flit leaves in cycle 6, two ends share a flit
# in cycle 7, and a carried line ends and a shared pool runs dry in cycle 8.
# PDR did not close the proof within three minutes, and the tenth cycle alone
# took about two processor-minutes.
# Line contents are cut at the builder, where they take no part in framing.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv tsy_ram_1r1w.sv tsy_flit_packer_pkg.sv tsy_flit_packer_stage.sv tsy_flit_packer_credits.sv tsy_flit_packer_sched.sv tsy_flit_packer_build.sv tsy_flit_packer.sv tb_flit_packer_check.sv fv_flit_packer.sv --top fv_flit_packer
prep -top fv_flit_packer
cutpoint w:dut.u_build.line w:dut.u_build.line_error

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/common/tsy_secded_pkg.sv
../../../rtl/common/tsy_fifo.sv
../../../rtl/common/tsy_rr_arb.sv
../../../rtl/common/tsy_secded_enc.sv
../../../rtl/common/tsy_secded_dec.sv
../../../rtl/common/tsy_ram_1r1w.sv
../../../rtl/link/packer/tsy_flit_packer_pkg.sv
../../../rtl/link/packer/tsy_flit_packer_stage.sv
../../../rtl/link/packer/tsy_flit_packer_credits.sv
../../../rtl/link/packer/tsy_flit_packer_sched.sv
../../../rtl/link/packer/tsy_flit_packer_build.sv
../../../rtl/link/packer/tsy_flit_packer.sv
../../unit/packer/tb_flit_packer_check.sv
fv_flit_packer.sv
