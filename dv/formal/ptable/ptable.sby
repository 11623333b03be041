# =============================================================================
# ptable.sby : persistent-request table, bounded to 10 cycles
# =============================================================================
# Two sockets (own socket 1, remote socket 0), two lines, one lookup port
# checked, action and broadcast queues two deep, re-send period 2.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 11
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL tsy_pkg.sv tsy_rr_arb.sv tsy_fifo.sv tsy_ptable_pkg.sv tsy_ptable_cam.sv tsy_ptable_pick.sv tsy_ptable.sv tb_ptable_props.sv fv_ptable.sv --top fv_ptable
prep -top fv_ptable

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/common/tsy_rr_arb.sv
../../../rtl/common/tsy_fifo.sv
../../../rtl/coh/ptable/tsy_ptable_pkg.sv
../../../rtl/coh/ptable/tsy_ptable_cam.sv
../../../rtl/coh/ptable/tsy_ptable_pick.sv
../../../rtl/coh/ptable/tsy_ptable.sv
../../unit/ptable/tb_ptable_props.sv
fv_ptable.sv
