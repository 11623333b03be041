+incdir+rtl/common
syn/ram/tsy_ram_1r1w.sv
syn/ram/tsy_ram_1rw.sv
syn/ramcheck/fakeram_32x46.sv
syn/ramcheck/fakeram7_128x64.sv
syn/ramcheck/fakeram7_256x32.sv
syn/ramcheck/fakeregfile_128x64.sv
syn/ramcheck/tb_ram_pkg.sv
syn/ramcheck/tb_ram_1rw_case.sv
syn/ramcheck/tb_ram_1r1w_case.sv
syn/ramcheck/tb_ram_wrap.sv
