// =============================================================================
// tsy_req_engine_cover.sv : request engine cover points
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_entry_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic deferred_i,
    input logic cancelled_i
);

  `TSY_COVER(cp_deferred_request, deferred_i, clk_i, rst_ni)
  `TSY_COVER(cp_engine_cancel, cancelled_i, clk_i, rst_ni)

endmodule

// Deferral on an acquire answer naming a tracker, and a cancel of a live entry
bind tsy_req_engine_entry tsy_req_engine_entry_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .deferred_i ((state_q == RQE_ACQ_WAIT) && (state_d == RQE_DEFER)
                 && (entry_d.wait_agent.kind == AGK_TRACKER)),
    .cancelled_i(cancel_hit && (state_q != RQE_FREE))
);
