-f rtl/common.f
-f rtl/hfilter.f
rtl/coh/tcache/tsy_tcache_pkg.sv
rtl/coh/tcache/tsy_tcache.sv
dv/unit/tcache/tb_tag_bank_check.sv
dv/unit/tcache/tb_tag_env.sv
dv/unit/tcache/tb_hfilter.sv
