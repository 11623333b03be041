-f rtl/common.f
dv/unit/common/tb_fifo.sv
