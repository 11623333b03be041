+incdir+rtl/common
rtl/common/tsy_ram_1r1w.sv
rtl/common/tsy_ram_1rw.sv
syn/ramcheck/tb_ram_pkg.sv
syn/ramcheck/tb_ram_1rw_case.sv
syn/ramcheck/tb_ram_1r1w_case.sv
syn/ramcheck/tb_ram_wrap.sv
