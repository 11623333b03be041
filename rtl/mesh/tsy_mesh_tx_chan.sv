// =============================================================================
// tsy_mesh_tx_chan.sv : credited mesh transmit channel with arbiter
// =============================================================================

`include "tsy_assert.svh"

module tsy_mesh_tx_chan
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
#(
    parameter  int unsigned SOURCES   = 2,
    parameter  int unsigned FLIT_BITS = 72,
    localparam int unsigned COUNT_W   = $clog2(MESH_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources, round-robin
    input  logic [SOURCES-1:0]                source_valid_i,
    output logic [SOURCES-1:0]                source_ready_o,
    input  logic [SOURCES-1:0][FLIT_BITS-1:0] source_flit_i,

    // Mesh side
    output logic                 mesh_valid_o,
    output logic [FLIT_BITS-1:0] mesh_flit_o,
    input  logic                 mesh_crd_i
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  logic                 run_q;
  logic                 pending_valid_q;
  logic [FLIT_BITS-1:0] pending_flit_q;
  logic [COUNT_W-1:0] held_d, held_q;
  logic                 send;
  logic                 take;
  logic                 room;
  logic [  SOURCES-1:0] grant;
  logic [ SOURCE_W-1:0] grant_idx;
  logic                 grant_valid;
  logic [FLIT_BITS-1:0] grant_flit;

  assign send = pending_valid_q && (held_q != '0);
  assign room = run_q && (!pending_valid_q || send);
  assign take = room && grant_valid;

  if (SOURCES > 1) begin : g_arb
    tsy_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (source_valid_i),
        .advance_i  (take),
        .gnt_o      (grant),
        .gnt_idx_o  (grant_idx),
        .gnt_valid_o(grant_valid)
    );
    assign grant_flit = source_flit_i[grant_idx];
  end else begin : g_single
    logic unused_grant_idx;
    assign grant            = source_valid_i;
    assign grant_idx        = '0;
    assign unused_grant_idx = grant_idx;
    assign grant_valid      = source_valid_i[0];
    assign grant_flit       = source_flit_i[0];
  end

  assign source_ready_o = grant & {SOURCES{room}};

  // ===========================================================================
  // Pending flit and credits
  // ===========================================================================

  assign held_d = held_q + COUNT_W'(mesh_crd_i) - COUNT_W'(send);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= 1'b0;
      pending_valid_q <= 1'b0;
      held_q          <= '0;
    end else begin
      run_q  <= 1'b1;
      held_q <= held_d;
      if (take) begin
        pending_valid_q <= 1'b1;
      end else if (send) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      pending_flit_q <= grant_flit;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                 out_valid_q;
  logic [FLIT_BITS-1:0] out_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_flit_q <= pending_flit_q;
    end
  end

  assign mesh_valid_o = out_valid_q;
  assign mesh_flit_o  = out_flit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_grant_not_over_limit, mesh_crd_i, (held_q < COUNT_W'(MESH_CREDITS)) || send,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_send_with_credit, send, held_q != '0, clk_i, rst_ni)
  `TSY_ASSERT(a_pending_stable, pending_valid_q && !send |=> $stable(pending_flit_q), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_mesh_crd_known, mesh_crd_i, clk_i, rst_ni)

  // A source holds its flit until it is taken
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    `TSY_ASSERT(
        a_source_held,
        source_valid_i[s] && !source_ready_o[s] |=> source_valid_i[s] && $stable(source_flit_i[s]),
        clk_i, rst_ni)
  end

endmodule
