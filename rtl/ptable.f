rtl/coh/ptable/tsy_ptable_pkg.sv
rtl/coh/ptable/tsy_ptable_cam.sv
rtl/coh/ptable/tsy_ptable_pick.sv
rtl/coh/ptable/tsy_ptable.sv
