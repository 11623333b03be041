rtl/cxs/tsy_cxs_parity.sv
rtl/cxs/tsy_cxs_tx.sv
rtl/cxs/tsy_cxs_rx.sv
rtl/cxs/tsy_cxs_port.sv
