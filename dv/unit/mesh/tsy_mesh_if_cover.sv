// =============================================================================
// tsy_mesh_if_cover.sv : mesh interface cover points
// =============================================================================

`include "tsy_assert.svh"

module tsy_mesh_if_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic req_empty_i,
    input logic rsp_empty_i,
    input logic dat_empty_i,
    input logic snp_empty_i
);

  `TSY_COVER(cp_credit_empty_req, req_empty_i, clk_i, rst_ni)
  `TSY_COVER(cp_credit_empty_rsp, rsp_empty_i, clk_i, rst_ni)
  `TSY_COVER(cp_credit_empty_dat, dat_empty_i, clk_i, rst_ni)
  `TSY_COVER(cp_credit_empty_snp, snp_empty_i, clk_i, rst_ni)

endmodule

// A transmit channel holding a flit with no credit left
bind tsy_mesh_if tsy_mesh_if_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_empty_i(u_tx_req.pending_valid_q && (u_tx_req.held_q == '0)),
    .rsp_empty_i(u_tx_rsp.pending_valid_q && (u_tx_rsp.held_q == '0)),
    .dat_empty_i(u_tx_dat.pending_valid_q && (u_tx_dat.held_q == '0)),
    .snp_empty_i(u_tx_snp.pending_valid_q && (u_tx_snp.held_q == '0))
);
