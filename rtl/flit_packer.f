rtl/link/packer/tsy_flit_packer_pkg.sv
rtl/link/packer/tsy_flit_packer_stage.sv
rtl/link/packer/tsy_flit_packer_credits.sv
rtl/link/packer/tsy_flit_packer_sched.sv
rtl/link/packer/tsy_flit_packer_build.sv
rtl/link/packer/tsy_flit_packer.sv
