// =============================================================================
// tb_rxbuf_bind.sv : property checker bound into the receive buffer
// =============================================================================

bind tsy_rx_buffer tb_rxbuf_props u_props (.*);
