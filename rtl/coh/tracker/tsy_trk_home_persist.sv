// =============================================================================
// tsy_trk_home_persist.sv : persistent request of one home entry
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_persist
  import tsy_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry side
    input logic start_i,
    input logic write_i,
    input logic finish_i,

    // Marked check
    output logic query_valid_o,
    input  logic query_grant_i,
    input  logic query_result_valid_i,
    input  logic query_marked_i,

    // Slot
    output logic               pact_valid_o,
    output logic               pact_write_o,
    input  logic               pact_grant_i,
    input  logic               pact_accept_i,
    input  logic [PSLOT_W-1:0] pact_slot_i,

    output logic               pdeact_valid_o,
    input  logic               pdeact_grant_i,
    output logic [PSLOT_W-1:0] slot_o,

    // Marked check repeated after HOME_POLL cycles
    output logic poll_o,

    output logic escalated_o,
    output logic fixed_o,
    output logic write_o,
    output logic cleared_o
);

  tsy_trk_home_phase_e phase_d, phase_q;
  logic [PSLOT_W-1:0] slot_d, slot_q;
  logic write_d, write_q;
  logic [HOME_POLL_W-1:0] poll_d, poll_q;

  // ===========================================================================
  // Phase
  // ===========================================================================

  always_comb begin
    phase_d = phase_q;
    slot_d  = slot_q;
    write_d = write_q;
    poll_d  = poll_q;

    unique case (phase_q)
      PP_NONE: begin
        if (start_i) begin
          phase_d = PP_QUERY;
        end
      end

      PP_QUERY: begin
        if (finish_i) begin
          phase_d = PP_NONE;
        end else if (query_grant_i) begin
          phase_d = PP_QUERY_WAIT;
        end
      end

      PP_QUERY_WAIT: begin
        if (query_result_valid_i) begin
          poll_d = '0;
          if (finish_i) begin
            phase_d = PP_NONE;
          end else if (query_marked_i) begin
            phase_d = PP_MARKED;
          end else begin
            phase_d = PP_ACT;
          end
        end
      end

      PP_MARKED: begin
        poll_d = poll_q + 1'b1;
        if (finish_i) begin
          phase_d = PP_NONE;
        end else if (poll_q == HOME_POLL_W'(HOME_POLL - 1)) begin
          phase_d = PP_QUERY;
        end
      end

      PP_ACT: begin
        if (finish_i) begin
          phase_d = PP_NONE;
        end else if (pact_grant_i) begin
          phase_d = PP_ACT_WAIT;
          write_d = write_i;
        end
      end

      PP_ACT_WAIT: begin
        if (pact_accept_i) begin
          phase_d = PP_HELD;
          slot_d  = pact_slot_i;
        end
      end

      PP_HELD: begin
        if (finish_i) begin
          phase_d = PP_DEACT;
        end
      end

      PP_DEACT: begin
        if (pdeact_grant_i) begin
          phase_d = PP_NONE;
        end
      end

      default: begin
        phase_d = PP_NONE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PP_NONE;
      slot_q  <= '0;
      write_q <= 1'b0;
      poll_q  <= '0;
    end else begin
      phase_q <= phase_d;
      slot_q  <= slot_d;
      write_q <= write_d;
      poll_q  <= poll_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign query_valid_o  = (phase_q == PP_QUERY) && !finish_i;
  assign pact_valid_o   = (phase_q == PP_ACT) && !finish_i;
  assign pact_write_o   = write_i;
  assign pdeact_valid_o = (phase_q == PP_DEACT);
  assign slot_o         = slot_q;

  assign escalated_o    = (phase_q != PP_NONE);
  assign fixed_o        = (phase_q == PP_ACT_WAIT) || (phase_q == PP_HELD);
  assign write_o        = write_q;
  assign cleared_o      = (phase_q != PP_NONE) && (phase_d == PP_NONE);

  logic poll_wrap;

  assign poll_wrap = (poll_q == HOME_POLL_W'(HOME_POLL - 1));
  assign poll_o    = (phase_q == PP_MARKED) && !finish_i && poll_wrap;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_query_grant, query_grant_i, query_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_query_result, query_result_valid_i, phase_q == PP_QUERY_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pact_grant, pact_grant_i, pact_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pact_accept, pact_accept_i, phase_q == PP_ACT_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pdeact_grant, pdeact_grant_i, pdeact_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_slot_range, phase_q == PP_HELD, 32'(slot_q) < PT_ENTRIES, clk_i, rst_ni)

endmodule
