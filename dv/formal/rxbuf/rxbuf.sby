# =============================================================================
# rxbuf.sby : receive-buffer slot and credit accounting, bounded to 8 cycles
# =============================================================================
# Full-size buffer, link enabled throughout, no parity error on the link. The
# sender holds 2 header credits a queue, 3 a bank and 2 a data queue. RAM read
# data is free (fv_ram_1r1w.sv). The queues' slot metadata is mapped to flops,
# because its two read ports in one memory cell form a false loop for the
# solver's netlist writer.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 7
multiclock off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . tsy_pkg.sv tsy_secded_pkg.sv tsy_fifo.sv tsy_rr_arb.sv tsy_secded_enc.sv tsy_secded_dec.sv fv_ram_1r1w.sv tsy_rxb_pkg.sv tsy_rxb_landing.sv tsy_rxb_extract.sv tsy_rxb_slot_store.sv tsy_rxb_commit.sv tsy_rxb_queues.sv tsy_rxb_heads.sv tsy_rxb_credits.sv tsy_rx_buffer.sv tb_rxbuf_props.sv tb_rxbuf_bind.sv fv_rxbuf.sv --top fv_rxbuf
prep -top fv_rxbuf
flatten
memory_map -formal */*u_queues.meta_q

[files]
../../../rtl/pkg/tsy_pkg.sv
../../../rtl/common/tsy_assert.svh
../../../rtl/common/tsy_secded_pkg.sv
../../../rtl/common/tsy_fifo.sv
../../../rtl/common/tsy_rr_arb.sv
../../../rtl/common/tsy_secded_enc.sv
../../../rtl/common/tsy_secded_dec.sv
../../../rtl/link/rxbuf/tsy_rxb_pkg.sv
../../../rtl/link/rxbuf/tsy_rxb_landing.sv
../../../rtl/link/rxbuf/tsy_rxb_extract.sv
../../../rtl/link/rxbuf/tsy_rxb_slot_store.sv
../../../rtl/link/rxbuf/tsy_rxb_commit.sv
../../../rtl/link/rxbuf/tsy_rxb_queues.sv
../../../rtl/link/rxbuf/tsy_rxb_heads.sv
../../../rtl/link/rxbuf/tsy_rxb_credits.sv
../../../rtl/link/rxbuf/tsy_rx_buffer.sv
../../unit/rxbuf/tb_rxbuf_props.sv
../../unit/rxbuf/tb_rxbuf_bind.sv
fv_ram_1r1w.sv
fv_rxbuf.sv
