+incdir+rtl/common
rtl/pkg/tsy_pkg.sv
rtl/common/tsy_secded_pkg.sv
rtl/common/tsy_fifo.sv
rtl/common/tsy_rr_arb.sv
rtl/common/tsy_sync.sv
rtl/common/tsy_secded_enc.sv
rtl/common/tsy_secded_dec.sv
rtl/common/tsy_ram_1r1w.sv
rtl/common/tsy_ram_1rw.sv
