// =============================================================================
// tsy_token_arrival_cover.sv : token arrival cover points
// =============================================================================

`include "tsy_assert.svh"

module tsy_token_arrival_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic no_tracker_i
);

  `TSY_COVER(cp_tokens_no_tracker, no_tracker_i, clk_i, rst_ni)

endmodule

// Remote tokens whose line has no tracker entry, which are sent home
bind tsy_token_arrival tsy_token_arrival_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .no_tracker_i(tc_rsp_valid_i && tc_rsp_ready_o && !remote_in.tracker)
);
