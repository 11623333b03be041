rtl/ctrl/tsy_ctrl_pkg.sv
rtl/ctrl/tsy_ctrl_err_record.sv
rtl/ctrl/tsy_ctrl_errors.sv
rtl/ctrl/tsy_ctrl_counters.sv
rtl/ctrl/tsy_ctrl.sv
