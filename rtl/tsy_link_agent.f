-f rtl/common.f
-f rtl/cxs_port.f
-f rtl/flit_packer.f
-f rtl/rx_buffer.f
-f rtl/router.f
rtl/link/tsy_link_agent.sv
