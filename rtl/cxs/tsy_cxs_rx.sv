// =============================================================================
// tsy_cxs_rx.sv : CXS receiver with explicit credit return
// =============================================================================

`include "tsy_assert.svh"

module tsy_cxs_rx
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and status
    input  logic                                 force_stop_i,
    input  logic                                 deact_hint_i,
    input  logic           [DEACT_TIMEOUT_W-1:0] deact_timeout_i,
    output tsy_cxs_state_e                       state_o,
    output logic                                 fatal_o,
    output logic                                 out_of_sequence_o,
    output logic                                 deact_timeout_o,
    output logic           [CXS_CTRL_CHECKS-1:0] ctrl_parity_o,
    output logic                                 cntl_parity_o,

    // Flits to the receive buffer
    output logic                                flit_valid_o,
    output logic          [         FLIT_W-1:0] flit_data_o,
    output tsy_cxs_cntl_t                       flit_cntl_o,
    output logic          [CHUNKS_PER_FLIT-1:0] flit_chunk_perr_o,
    output logic                                flit_cntl_perr_o,
    input  logic                                slot_free_i,

    // CXS RX interface
    input  logic                     cxs_valid_i,
    input  logic                     cxs_validchk_i,
    input  logic [       FLIT_W-1:0] cxs_data_i,
    input  logic [CXS_DATACHK_W-1:0] cxs_datachk_i,
    input  logic [   CXS_CNTL_W-1:0] cxs_cntl_i,
    input  logic [CXS_CNTLCHK_W-1:0] cxs_cntlchk_i,
    output logic                     cxs_crdgnt_o,
    output logic                     cxs_crdgntchk_o,
    input  logic                     cxs_crdrtn_i,
    input  logic                     cxs_crdrtnchk_i,
    input  logic                     cxs_activereq_i,
    input  logic                     cxs_activereqchk_i,
    output logic                     cxs_activeack_o,
    output logic                     cxs_activeackchk_o,
    output logic                     cxs_deacthint_o
);

  localparam int unsigned LAND_W = $clog2(RXB_LAND_FLITS + 1);
  localparam int unsigned BYTES_A_CHUNK = CXS_DATACHK_W / CHUNKS_PER_FLIT;
  localparam int unsigned SUM_W = LAND_W + 1;

  // ===========================================================================
  // Signals
  // ===========================================================================

  tsy_cxs_state_e state_d, state_q;
  logic [CXS_CREDIT_W-1:0] outstanding_d, outstanding_q;
  logic [LAND_W-1:0] landed_d, landed_q;
  logic [DEACT_TIMEOUT_W-1:0] timer_d, timer_q;
  logic grant_d, grant_q;
  logic ack_d, ack_q;
  logic                       deact_hint_q;
  logic                       credit_free;
  logic                       stop;
  logic                       sequence_error;
  logic                       timeout_error;
  logic                       credit_error;
  logic                       deliver;
  logic                       lost_flit;
  logic                       land_room_d, land_room_q;
  logic                       credit_back;

  // Synchronized REQ and its check bit
  logic [                1:0] req_pair;
  logic                       req_sync;
  logic                       reqchk_sync;
  logic                       req_mismatch;
  logic [                1:0] mismatch_run_q;
  logic                       req_parity_error;

  // Input stage
  logic                       in_valid_q;
  logic                       in_validchk_q;
  logic [         FLIT_W-1:0] in_data_q;
  logic [  CXS_DATACHK_W-1:0] in_datachk_q;
  logic [     CXS_CNTL_W-1:0] in_cntl_q;
  logic [  CXS_CNTLCHK_W-1:0] in_cntlchk_q;
  logic                       in_crdrtn_q;
  logic                       in_crdrtnchk_q;

  // Checks
  logic [  CXS_DATACHK_W-1:0] datachk_expect;
  logic [  CXS_CNTLCHK_W-1:0] cntlchk_expect;
  logic [  CXS_DATACHK_W-1:0] byte_error;
  logic [CHUNKS_PER_FLIT-1:0] chunk_error;
  logic                       cntl_error;
  logic                       validchk_error;
  logic                       crdrtnchk_error;
  logic                       sequence_error_q;
  logic                       timeout_error_q;
  logic [CXS_CTRL_CHECKS-1:0] ctrl_parity_q;
  logic                       cntl_parity_q;

  // ===========================================================================
  // REQ synchronizer
  // ===========================================================================

  // REQ and REQCHK share one synchronizer so both arrive in the same cycle
  tsy_sync #(
      .WIDTH      (2),
      .STAGES     (2),
      .RESET_VALUE(2'b10)
  ) u_req_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i({cxs_activereqchk_i, cxs_activereq_i}),
      .sync_o (req_pair)
  );

  assign req_sync         = req_pair[0];
  assign reqchk_sync      = req_pair[1];
  assign req_mismatch     = (req_sync == reqchk_sync);

  // A single cycle of disagreement is skew between the two synchronizer bits
  assign req_parity_error = req_mismatch && (mismatch_run_q == 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_run_q <= '0;
    end else if (!req_mismatch) begin
      mismatch_run_q <= '0;
    end else if (mismatch_run_q != 2'd2) begin
      mismatch_run_q <= mismatch_run_q + 1'b1;
    end
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q     <= 1'b0;
      in_validchk_q  <= 1'b1;
      in_crdrtn_q    <= 1'b0;
      in_crdrtnchk_q <= 1'b1;
    end else begin
      in_valid_q     <= cxs_valid_i;
      in_validchk_q  <= cxs_validchk_i;
      in_crdrtn_q    <= cxs_crdrtn_i;
      in_crdrtnchk_q <= cxs_crdrtnchk_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cxs_valid_i) begin
      in_data_q    <= cxs_data_i;
      in_datachk_q <= cxs_datachk_i;
      in_cntl_q    <= cxs_cntl_i;
      in_cntlchk_q <= cxs_cntlchk_i;
    end
  end

  // ===========================================================================
  // Parity checks
  // ===========================================================================

  tsy_cxs_parity #(
      .WIDTH(FLIT_W)
  ) u_data_parity (
      .data_i (in_data_q),
      .check_o(datachk_expect)
  );

  tsy_cxs_parity #(
      .WIDTH(CXS_CNTL_W)
  ) u_cntl_parity (
      .data_i (in_cntl_q),
      .check_o(cntlchk_expect)
  );

  assign byte_error = datachk_expect ^ in_datachk_q;

  for (genvar c = 0; c < CHUNKS_PER_FLIT; c++) begin : g_chunk
    assign chunk_error[c] = in_valid_q && (|byte_error[c*BYTES_A_CHUNK+:BYTES_A_CHUNK]);
  end

  // Data-path checks need VALID, control checks run every cycle
  assign cntl_error = in_valid_q && (cntlchk_expect != in_cntlchk_q);
  assign validchk_error = (in_validchk_q == in_valid_q);
  assign crdrtnchk_error = (in_crdrtnchk_q == in_crdrtn_q);

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A flit or return with no credit outstanding is dropped and reported
  assign credit_error = !force_stop_i && (in_valid_q || in_crdrtn_q) &&
                        ((outstanding_q == '0) || (in_valid_q && in_crdrtn_q));
  assign deliver = in_valid_q && !force_stop_i && !credit_error;
  assign credit_back = in_crdrtn_q && !force_stop_i && !credit_error;

  // A VALID check error without VALID may be a flit lost with its credit.
  // It is handed on as an empty flit with a control error, so the receive
  // buffer takes the link down as for the same error in a flit, in order
  // with the flits before it. The empty flit takes the landing slot above the
  // credit count, and one that finds no room follows another that is still
  // on its way.
  assign lost_flit = !in_valid_q && validchk_error && !force_stop_i && land_room_q;

  // Landing slots in use plus credits out must stay below the landing credit count
  assign credit_free = (SUM_W'(landed_q) + SUM_W'(outstanding_q)) < SUM_W'(CXS_MAX_CREDIT);
  assign land_room_d = (SUM_W'(landed_d) + SUM_W'(outstanding_d)) < SUM_W'(RXB_LAND_FLITS);

  // ===========================================================================
  // Activation state machine
  // ===========================================================================

  always_comb begin
    state_d        = state_q;
    timer_d        = '0;
    sequence_error = credit_error;
    timeout_error  = 1'b0;

    unique case (state_q)
      CXS_STOP: begin
        if (req_sync) begin
          state_d = CXS_ACTIVATE;
        end
      end

      // ACK waits for an empty landing buffer
      CXS_ACTIVATE: begin
        if (!req_sync) begin
          sequence_error = 1'b1;
        end else if (landed_q == '0) begin
          state_d = CXS_RUN;
        end
      end

      CXS_RUN: begin
        if (!req_sync) begin
          state_d = CXS_DEACTIVATE;
        end
      end

      // ACK falls once every credit has come back
      CXS_DEACTIVATE: begin
        if (req_sync) begin
          sequence_error = 1'b1;
        end else if ((outstanding_q == '0) && !credit_back && !deliver) begin
          state_d = CXS_STOP;
        end else if (timer_q == deact_timeout_i) begin
          timeout_error = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      default: begin
        state_d = CXS_STOP;
      end
    endcase

    if (force_stop_i) begin
      sequence_error = 1'b0;
      timeout_error  = 1'b0;
    end
  end

  assign stop    = force_stop_i || sequence_error || timeout_error;
  assign ack_d   = ((state_d == CXS_RUN) || (state_d == CXS_DEACTIVATE)) && !stop;
  assign grant_d = ack_d && req_sync && credit_free;

  always_comb begin
    outstanding_d = outstanding_q;
    if (grant_d) begin
      outstanding_d = outstanding_d + 1'b1;
    end
    if (deliver || credit_back) begin
      outstanding_d = outstanding_d - 1'b1;
    end
    if (stop) begin
      outstanding_d = '0;
    end
  end

  // The landing count follows the buffer itself, which drains whatever the link does
  always_comb begin
    landed_d = landed_q;
    if (deliver || lost_flit) begin
      landed_d = landed_d + 1'b1;
    end
    if (slot_free_i && (landed_q != '0)) begin
      landed_d = landed_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CXS_STOP;
      outstanding_q <= '0;
      landed_q      <= '0;
      timer_q       <= '0;
      grant_q       <= 1'b0;
      ack_q         <= 1'b0;
      deact_hint_q  <= 1'b0;
      land_room_q   <= 1'b1;
    end else begin
      state_q       <= stop ? CXS_STOP : state_d;
      outstanding_q <= outstanding_d;
      landed_q      <= landed_d;
      timer_q       <= stop ? '0 : timer_d;
      grant_q       <= grant_d;
      ack_q         <= ack_d;
      deact_hint_q  <= deact_hint_i && !force_stop_i;
      land_room_q   <= land_room_d;
    end
  end

  // ===========================================================================
  // Error pulses
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_error_q <= 1'b0;
      timeout_error_q  <= 1'b0;
      ctrl_parity_q    <= '0;
      cntl_parity_q    <= 1'b0;
    end else begin
      sequence_error_q <= sequence_error;
      timeout_error_q  <= timeout_error;
      ctrl_parity_q    <= {req_parity_error, crdrtnchk_error};
      cntl_parity_q    <= cntl_error || validchk_error;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign state_o            = state_q;
  assign fatal_o            = sequence_error || timeout_error;
  assign out_of_sequence_o  = sequence_error_q;
  assign deact_timeout_o    = timeout_error_q;
  assign ctrl_parity_o      = ctrl_parity_q;
  assign cntl_parity_o      = cntl_parity_q;

  assign flit_valid_o       = deliver || lost_flit;
  assign flit_data_o        = in_data_q;
  assign flit_cntl_o        = lost_flit ? '0 : in_cntl_q;
  assign flit_chunk_perr_o  = chunk_error;
  assign flit_cntl_perr_o   = (in_valid_q && (cntl_error || validchk_error)) || lost_flit;

  assign cxs_crdgnt_o       = grant_q;
  assign cxs_crdgntchk_o    = ~grant_q;
  assign cxs_activeack_o    = ack_q;
  assign cxs_activeackchk_o = ~ack_q;
  assign cxs_deacthint_o    = deact_hint_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic          [CXS_CREDIT_W:0] wire_outstanding_q;
  logic                           forced_q;
  tsy_cxs_cntl_t                  cntl_in;
  logic                           cntl_in_good;

  // Outstanding credits as the wires show them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_outstanding_q <= '0;
      forced_q           <= 1'b0;
    end else begin
      forced_q <= stop;
      if (stop) begin
        wire_outstanding_q <= '0;
      end else begin
        wire_outstanding_q <= wire_outstanding_q + (CXS_CREDIT_W + 1)'(cxs_crdgnt_o)
                                                 - (CXS_CREDIT_W + 1)'(cxs_valid_i)
                                                 - (CXS_CREDIT_W + 1)'(cxs_crdrtn_i);
      end
    end
  end

  assign cntl_in      = cxs_cntl_i;
  assign cntl_in_good = (cxs_cntlchk_i == cntl_parity_of(cxs_cntl_i));

  function automatic logic [CXS_CNTLCHK_W-1:0] cntl_parity_of(logic [CXS_CNTL_W-1:0] cntl);
    logic [CXS_CNTLCHK_W*8-1:0] padded;
    padded = (CXS_CNTLCHK_W * 8)'(cntl);
    for (int unsigned b = 0; b < CXS_CNTLCHK_W; b++) begin
      cntl_parity_of[b] = ~^padded[b*8+:8];
    end
  endfunction

  // The empty flit of a lost VALID needs a landing slot above the credit count
  if (RXB_LAND_FLITS <= CXS_MAX_CREDIT) begin : g_landing_size
    $error("RXB_LAND_FLITS must exceed CXS_MAX_CREDIT");
  end

  // Grants
  `TSY_ASSERT(a_rx_grant_with_ack, cxs_crdgnt_o |-> cxs_activeack_o, clk_i, rst_ni)
  `TSY_ASSERT(a_rx_no_grant_req_low, cxs_crdgnt_o |-> $past(req_sync), clk_i, rst_ni)
  `TSY_ASSERT(
      a_rx_landing_bound,
      (LAND_W + 1)'(landed_q) + (LAND_W + 1)'(outstanding_q) <= (LAND_W + 1)'(RXB_LAND_FLITS),
      clk_i, rst_ni)
  `TSY_ASSERT(a_rx_room_matches, land_room_q == ((SUM_W'(landed_q) + SUM_W'(outstanding_q))
                                               < SUM_W'(RXB_LAND_FLITS)), clk_i, rst_ni)
  `TSY_ASSERT(a_rx_slot_free_known, slot_free_i |-> (landed_q != '0), clk_i, rst_ni)

  // ACK falls only with every credit back, unless the link is forced down
  `TSY_ASSERT(a_rx_ack_fall_empty, ($fell(cxs_activeack_o) && !forced_q) |-> (outstanding_q == '0),
              clk_i, rst_ni)
  `TSY_ASSERT(a_rx_ack_rise_empty, $rose(cxs_activeack_o) |-> (outstanding_q <= CXS_CREDIT_W'(1)),
              clk_i, rst_ni)

  // Peer as transmitter, checked while the link is up
  `TSY_ASSERT_IF(a_rx_peer_no_return_with_valid, !force_stop_i, !(cxs_valid_i && cxs_crdrtn_i),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_flit_needs_credit,
                 !force_stop_i && !forced_q && (cxs_valid_i || cxs_crdrtn_i),
                 wire_outstanding_q != '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_valid_under_ack, !force_stop_i && !forced_q && (state_q != CXS_STOP),
                 !cxs_valid_i || cxs_activeack_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_start_packed, cxs_valid_i && cntl_in_good, cntl_in.start != 2'b10,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_end_packed, cxs_valid_i && cntl_in_good, cntl_in.end_ != 2'b10, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_enderror_with_end, cxs_valid_i && cntl_in_good,
                 (cntl_in.end_error & ~cntl_in.end_) == 2'b00, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_start_ptr_order, cxs_valid_i && cntl_in_good && (cntl_in.start == 2'b11),
                 cntl_in.start1_ptr > cntl_in.start0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rx_peer_end_ptr_order, cxs_valid_i && cntl_in_good && (cntl_in.end_ == 2'b11),
                 cntl_in.end1_ptr > cntl_in.end0_ptr, clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_rx_known, {cxs_crdgnt_o, cxs_activeack_o, cxs_deacthint_o, flit_valid_o},
                    clk_i, rst_ni)

  // Outputs low in reset
  a_rx_reset_low :
  assert property (@(posedge clk_i) !rst_ni |-> !(cxs_crdgnt_o || cxs_activeack_o || cxs_deacthint_o || flit_valid_o))
  else $error("%m: assertion a_rx_reset_low failed");

  // Nothing rises before the first edge with reset released
  a_rx_reset_edge :
  assert property (@(posedge clk_i) rst_ni && !$past(
      rst_ni
  ) |-> !(cxs_crdgnt_o || cxs_activeack_o || cxs_deacthint_o))
  else $error("%m: assertion a_rx_reset_edge failed");

  // Coverage
  `TSY_COVER(c_rx_single_mismatch, req_mismatch && (mismatch_run_q == 2'd0), clk_i, rst_ni)
  `TSY_COVER(c_rx_landing_full, !credit_free && (state_q == CXS_RUN), clk_i, rst_ni)
  `TSY_COVER(c_rx_return_in_deactivate, (state_q == CXS_DEACTIVATE) && in_crdrtn_q, clk_i, rst_ni)
`endif

endmodule
