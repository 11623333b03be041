-f rtl/common.f
-f rtl/flit_packer.f
dv/unit/packer/tb_flit_packer.sv
dv/unit/packer/tb_flit_packer_check.sv
