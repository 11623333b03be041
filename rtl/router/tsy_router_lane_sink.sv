// =============================================================================
// tsy_router_lane_sink.sv : two local sinks of a request lane
// =============================================================================

`include "tsy_assert.svh"

module tsy_router_lane_sink
  import tsy_pkg::*;
#(
    parameter  int unsigned N     = 4,
    // Sinks in use, 1 leaves the second sink idle
    parameter  int unsigned SINKS = LANE_SINKS,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources with a local copy pending
    input logic [N-1:0] request_i,

    // Sink handshakes, first sink at index 0
    output logic [LANE_SINKS-1:0]            valid_o,
    input  logic [LANE_SINKS-1:0]            ready_i,
    output logic [LANE_SINKS-1:0][IDX_W-1:0] select_o,

    // Sources whose copy was taken by either sink
    output logic [N-1:0] taken_o
);

  localparam int unsigned FIRST = 0;
  localparam int unsigned SECOND = 1;

  // Lowest request at or above the mask, else the lowest request
  function automatic logic [N-1:0] rr_pick(logic [N-1:0] request, logic [N-1:0] mask);
    logic [N-1:0] masked;
    masked = request & mask;
    if (masked != '0) begin
      return masked & ~(masked - 1'b1);
    end
    return request & ~(request - 1'b1);
  endfunction

  function automatic logic [N-1:0] highest(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (bits[i]) begin
        result = N'(1) << i;
      end
    end
    return result;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(logic [N-1:0] onehot);
    logic [IDX_W-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot[i]) begin
        result = IDX_W'(i);
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Held copies
  // ===========================================================================

  // A copy on show stays on its sink until it is accepted
  logic [LANE_SINKS-1:0] hold_d, hold_q;
  logic [LANE_SINKS-1:0][IDX_W-1:0] hold_src_d, hold_src_q;
  logic [LANE_SINKS-1:0]        use_hold;
  logic [LANE_SINKS-1:0][N-1:0] held;

  for (genvar k = 0; k < LANE_SINKS; k++) begin : g_held
    assign use_hold[k] = hold_q[k] && request_i[hold_src_q[k]];
    assign held[k]     = use_hold[k] ? (N'(1) << hold_src_q[k]) : '0;
  end

  // ===========================================================================
  // Grants
  // ===========================================================================

  // Both picks come from one round-robin pointer, the second from the
  // requests left after the first, so neither waits on the sinks' readies.
  logic [N-1:0] mask_d, mask_q;
  logic [         N-1:0]        free;
  logic [         N-1:0]        first_pick;
  logic [         N-1:0]        second_pick;
  logic [LANE_SINKS-1:0][N-1:0] grant;
  logic [LANE_SINKS-1:0]        accept;

  always_comb begin
    free         = request_i & ~held[FIRST] & ~held[SECOND];
    first_pick   = rr_pick(free, mask_q);
    second_pick  = rr_pick(free & ~first_pick, mask_q);

    grant[FIRST] = use_hold[FIRST] ? held[FIRST] : first_pick;
    if (SINKS < 2) begin
      grant[SECOND] = '0;
    end else if (use_hold[SECOND]) begin
      grant[SECOND] = held[SECOND];
    end else begin
      grant[SECOND] = use_hold[FIRST] ? first_pick : second_pick;
    end
  end

  for (genvar k = 0; k < LANE_SINKS; k++) begin : g_sink
    assign valid_o[k]    = (grant[k] != '0);
    assign select_o[k]   = index_of(grant[k]);
    assign accept[k]     = valid_o[k] && ready_i[k];
    assign hold_d[k]     = valid_o[k] && !ready_i[k];
    assign hold_src_d[k] = select_o[k];
  end

  always_comb begin
    taken_o = '0;
    for (int unsigned k = 0; k < LANE_SINKS; k++) begin
      if (accept[k]) begin
        taken_o = taken_o | grant[k];
      end
    end
  end

  // ===========================================================================
  // Pointer
  // ===========================================================================

  // Past the taken source that came last in the current order, where the
  // sources below the mask come after those at or above it
  logic [N-1:0] wrapped;
  logic [N-1:0] last_taken;

  always_comb begin
    wrapped    = taken_o & ~mask_q;
    last_taken = (wrapped != '0) ? highest(wrapped) : highest(taken_o);
    mask_d     = mask_q;
    if (taken_o != '0) begin
      mask_d = ~((last_taken << 1) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q     <= '1;
      hold_q     <= '0;
      hold_src_q <= '0;
    end else begin
      mask_q     <= mask_d;
      hold_q     <= hold_d;
      hold_src_q <= hold_src_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_grants_apart, (grant[FIRST] & grant[SECOND]) == '0, clk_i, rst_ni)
  `TSY_ASSERT(a_second_idle, SINKS > 1 || !valid_o[SECOND], clk_i, rst_ni)

  for (genvar k = 0; k < LANE_SINKS; k++) begin : g_check
    `TSY_ASSERT(a_grant_onehot, $onehot0(grant[k]), clk_i, rst_ni)
    `TSY_ASSERT(a_grant_requested, (grant[k] & ~request_i) == '0, clk_i, rst_ni)
    `TSY_ASSERT(a_held, (valid_o[k] && !ready_i[k]) |=> (valid_o[k] && $stable(select_o[k])), clk_i,
                rst_ni)
  end

  // Two pending copies fill both sinks
  `TSY_ASSERT(a_both_used, SINKS < 2 || $countones(request_i) < 2 || (valid_o == '1), clk_i, rst_ni)

endmodule
