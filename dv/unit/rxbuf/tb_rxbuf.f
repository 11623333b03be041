-f rtl/common.f
-f rtl/rx_buffer.f
dv/unit/rxbuf/tb_rxbuf.sv
