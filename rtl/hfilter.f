rtl/coh/common/tsy_tag_pkg.sv
rtl/coh/common/tsy_tag_issue.sv
rtl/coh/common/tsy_tag_bank_select.sv
rtl/coh/common/tsy_tag_bank_action.sv
rtl/coh/common/tsy_tag_bank.sv
rtl/coh/common/tsy_tag_array.sv
rtl/coh/hfilter/tsy_hfilter_pkg.sv
rtl/coh/hfilter/tsy_hfilter.sv
