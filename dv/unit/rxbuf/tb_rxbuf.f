-f rtl/common.f
-f rtl/rx_buffer.f
dv/unit/rxbuf/tb_rxbuf.sv
dv/unit/rxbuf/tb_rxbuf_props.sv
dv/unit/rxbuf/tb_rxbuf_bind.sv
