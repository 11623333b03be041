rtl/mesh/tsy_mesh_pkg.sv
rtl/mesh/tsy_mesh_rx_chan.sv
rtl/mesh/tsy_mesh_tx_chan.sv
rtl/mesh/tsy_mesh_snoop.sv
rtl/mesh/tsy_mesh_if.sv
