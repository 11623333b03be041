-f rtl/common.f
-f rtl/tcache.f
rtl/coh/hfilter/tsy_hfilter_pkg.sv
rtl/coh/hfilter/tsy_hfilter.sv
dv/unit/tcache/tb_tag_bank_check.sv
dv/unit/tcache/tb_tag_env.sv
dv/unit/tcache/tb_tcache_full.sv
