rtl/coh/common/tsy_tag_pkg.sv
rtl/coh/common/tsy_tag_issue.sv
rtl/coh/common/tsy_tag_bank_select.sv
rtl/coh/common/tsy_tag_bank_action.sv
rtl/coh/common/tsy_tag_bank.sv
rtl/coh/common/tsy_tag_array.sv
rtl/coh/tcache/tsy_tcache_pkg.sv
rtl/coh/tcache/tsy_tcache.sv
