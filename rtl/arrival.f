rtl/coh/arrival/tsy_token_arrival_pkg.sv
rtl/coh/arrival/tsy_token_arrival_filter.sv
rtl/coh/arrival/tsy_token_arrival_wbuf.sv
rtl/coh/arrival/tsy_token_arrival_out.sv
rtl/coh/arrival/tsy_token_arrival.sv
