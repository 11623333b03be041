rtl/link/rxbuf/tsy_rxb_pkg.sv
rtl/link/rxbuf/tsy_rxb_landing.sv
rtl/link/rxbuf/tsy_rxb_extract.sv
rtl/link/rxbuf/tsy_rxb_slot_store.sv
rtl/link/rxbuf/tsy_rxb_commit.sv
rtl/link/rxbuf/tsy_rxb_queues.sv
rtl/link/rxbuf/tsy_rxb_heads.sv
rtl/link/rxbuf/tsy_rxb_credits.sv
rtl/link/rxbuf/tsy_rx_buffer.sv
