-f rtl/tsy_link_agent.f
dv/link/plane/link_plane_agent.sv
