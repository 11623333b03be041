// =============================================================================
// tsy_trk_home_cover.sv : home snoop tracker cover points
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_entry_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic write_retry_i
);

  `TSY_COVER(cp_write_pending_retry, write_retry_i, clk_i, rst_ni)

endmodule

// A bound snoop answered with a retry because the line's dirty data is still
// on its way to memory
bind tsy_trk_home_entry tsy_trk_home_entry_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_retry_i((state_q == HS_ACTIVE) && snoop_q && !answer_q && (filter_wp_q || writing))
);
