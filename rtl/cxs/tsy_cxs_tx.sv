// =============================================================================
// tsy_cxs_tx.sv : CXS transmitter with explicit credit return
// =============================================================================

`include "tsy_assert.svh"

module tsy_cxs_tx
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control and status
    input  logic                                 force_stop_i,
    input  logic                                 active_req_i,
    input  logic           [DEACT_TIMEOUT_W-1:0] deact_timeout_i,
    output tsy_cxs_state_e                       state_o,
    output logic                                 deact_hint_o,
    output logic                                 fatal_o,
    output logic                                 out_of_sequence_o,
    output logic                                 deact_timeout_o,
    output logic           [CXS_CTRL_CHECKS-1:0] ctrl_parity_o,

    // Flits from the packer
    input  logic                       flit_valid_i,
    output logic                       flit_ready_o,
    input  logic          [FLIT_W-1:0] flit_data_i,
    input  tsy_cxs_cntl_t              flit_cntl_i,

    // CXS TX interface
    output logic                     cxs_valid_o,
    output logic                     cxs_validchk_o,
    output logic [       FLIT_W-1:0] cxs_data_o,
    output logic [CXS_DATACHK_W-1:0] cxs_datachk_o,
    output logic [   CXS_CNTL_W-1:0] cxs_cntl_o,
    output logic [CXS_CNTLCHK_W-1:0] cxs_cntlchk_o,
    input  logic                     cxs_crdgnt_i,
    input  logic                     cxs_crdgntchk_i,
    output logic                     cxs_crdrtn_o,
    output logic                     cxs_crdrtnchk_o,
    output logic                     cxs_activereq_o,
    output logic                     cxs_activereqchk_o,
    input  logic                     cxs_activeack_i,
    input  logic                     cxs_activeackchk_i,
    input  logic                     cxs_deacthint_i
);

  localparam logic [CXS_CREDIT_W-1:0] CREDIT_MAX = CXS_CREDIT_W'(CXS_MAX_CREDIT);

  // ===========================================================================
  // State
  // ===========================================================================

  tsy_cxs_state_e state_d, state_q;
  logic [CXS_CREDIT_W-1:0] credit_d, credit_q;
  logic [DEACT_TIMEOUT_W-1:0] timer_d, timer_q;
  logic valid_d, valid_q;
  logic crdrtn_d, crdrtn_q;
  logic req_d, req_q;
  logic                                deact_hint_q;
  logic                                sequence_error;
  logic                                timeout_error;
  logic          [CXS_CTRL_CHECKS-1:0] parity_error;
  logic                                sequence_error_q;
  logic                                timeout_error_q;
  logic          [CXS_CTRL_CHECKS-1:0] parity_error_q;
  logic                                accept;
  logic                                stop;
  logic          [         FLIT_W-1:0] data_q;
  tsy_cxs_cntl_t                       cntl_q;
  logic [CXS_DATACHK_W-1:0] datachk_d, datachk_q;
  logic [CXS_CNTLCHK_W-1:0] cntlchk_d, cntlchk_q;

  // ===========================================================================
  // Flit acceptance
  // ===========================================================================

  // A credit granted in cycle t is in credit_q from t+1, the first cycle it may be used
  assign flit_ready_o = (state_q == CXS_RUN) && (credit_q != '0) && active_req_i && !force_stop_i;
  assign accept       = flit_valid_i && flit_ready_o;

  // ===========================================================================
  // Activation state machine
  // ===========================================================================

  always_comb begin
    state_d        = state_q;
    timer_d        = '0;
    sequence_error = 1'b0;
    timeout_error  = 1'b0;

    unique case (state_q)
      CXS_STOP: begin
        if (cxs_crdgnt_i) begin
          sequence_error = 1'b1;
        end else if (active_req_i && !cxs_activeack_i) begin
          state_d = CXS_ACTIVATE;
        end
      end

      // Credits that overtake ACK are counted here
      CXS_ACTIVATE: begin
        if (cxs_activeack_i) begin
          state_d = CXS_RUN;
        end
      end

      CXS_RUN: begin
        if (!cxs_activeack_i) begin
          sequence_error = 1'b1;
        end else if (!active_req_i) begin
          state_d = CXS_DEACTIVATE;
        end
      end

      CXS_DEACTIVATE: begin
        if (!cxs_activeack_i) begin
          sequence_error = (credit_q != '0) || cxs_crdgnt_i;
          state_d        = CXS_STOP;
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

    // A grant beyond the maximum is the peer's fault
    if (cxs_crdgnt_i && (credit_q == CREDIT_MAX) && !accept) begin
      sequence_error = 1'b1;
    end

    if (force_stop_i) begin
      sequence_error = 1'b0;
      timeout_error  = 1'b0;
    end
  end

  assign stop = force_stop_i || sequence_error || timeout_error;

  // ===========================================================================
  // Credit counter and return
  // ===========================================================================

  always_comb begin
    crdrtn_d = (state_q == CXS_DEACTIVATE) && (credit_q != '0);
    credit_d = credit_q;

    if (cxs_crdgnt_i) begin
      credit_d = credit_d + 1'b1;
    end
    if (accept) begin
      credit_d = credit_d - 1'b1;
    end
    if (crdrtn_d) begin
      credit_d = credit_d - 1'b1;
    end

    if (stop) begin
      crdrtn_d = 1'b0;
      credit_d = '0;
    end
  end

  // REQ and VALID fall on the same edge when the link is stopped, so no flit follows REQ
  assign valid_d = accept && !stop;
  assign req_d   = ((state_d == CXS_ACTIVATE) || (state_d == CXS_RUN)) && !stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CXS_STOP;
      credit_q <= '0;
      timer_q  <= '0;
      valid_q  <= 1'b0;
      crdrtn_q <= 1'b0;
      req_q    <= 1'b0;
    end else begin
      state_q  <= stop ? CXS_STOP : state_d;
      credit_q <= credit_d;
      timer_q  <= stop ? '0 : timer_d;
      valid_q  <= valid_d;
      crdrtn_q <= crdrtn_d;
      req_q    <= req_d;
    end
  end

  // ===========================================================================
  // Flit output register
  // ===========================================================================

  tsy_cxs_parity #(
      .WIDTH(FLIT_W)
  ) u_data_parity (
      .data_i (flit_data_i),
      .check_o(datachk_d)
  );

  tsy_cxs_parity #(
      .WIDTH(CXS_CNTL_W)
  ) u_cntl_parity (
      .data_i (flit_cntl_i),
      .check_o(cntlchk_d)
  );

  // Payload is held between flits. It is reset to zero with odd check bits,
  // because the check outputs must carry odd parity in reset too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q    <= '0;
      cntl_q    <= '0;
      datachk_q <= '1;
      cntlchk_q <= '1;
    end else if (accept) begin
      data_q    <= flit_data_i;
      cntl_q    <= flit_cntl_i;
      datachk_q <= datachk_d;
      cntlchk_q <= cntlchk_d;
    end
  end

  // ===========================================================================
  // Control parity checks and error pulses
  // ===========================================================================

  assign parity_error[0] = (cxs_crdgntchk_i == cxs_crdgnt_i);
  assign parity_error[1] = (cxs_activeackchk_i == cxs_activeack_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_error_q <= 1'b0;
      timeout_error_q  <= 1'b0;
      parity_error_q   <= '0;
      deact_hint_q     <= 1'b0;
    end else begin
      sequence_error_q <= sequence_error;
      timeout_error_q  <= timeout_error;
      parity_error_q   <= parity_error;
      deact_hint_q     <= cxs_deacthint_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign state_o            = state_q;
  assign deact_hint_o       = deact_hint_q;
  assign fatal_o            = sequence_error || timeout_error;
  assign out_of_sequence_o  = sequence_error_q;
  assign deact_timeout_o    = timeout_error_q;
  assign ctrl_parity_o      = parity_error_q;

  assign cxs_valid_o        = valid_q;
  assign cxs_validchk_o     = ~valid_q;
  assign cxs_data_o         = data_q;
  assign cxs_datachk_o      = datachk_q;
  assign cxs_cntl_o         = cntl_q;
  assign cxs_cntlchk_o      = cntlchk_q;
  assign cxs_crdrtn_o       = crdrtn_q;
  assign cxs_crdrtnchk_o    = ~crdrtn_q;
  assign cxs_activereq_o    = req_q;
  assign cxs_activereqchk_o = ~req_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [CXS_CREDIT_W:0] wire_credit_q;
  logic                  ack_seen_q;
  logic                  forced_q;

  // Credits as the wires show them: grants in, flits and returns out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_credit_q <= '0;
      ack_seen_q    <= 1'b0;
      forced_q      <= 1'b0;
    end else begin
      forced_q <= stop;
      if (stop) begin
        wire_credit_q <= '0;
      end else begin
        wire_credit_q <= wire_credit_q + (CXS_CREDIT_W + 1)'(cxs_crdgnt_i)
                                       - (CXS_CREDIT_W + 1)'(cxs_valid_o)
                                       - (CXS_CREDIT_W + 1)'(cxs_crdrtn_o);
      end
      ack_seen_q <= cxs_activereq_o && (ack_seen_q || cxs_activeack_i);
    end
  end

  tsy_cxs_cntl_t cntl_view;
  assign cntl_view = cntl_q;

  // Credits
  `TSY_ASSERT(a_tx_flit_needs_credit, cxs_valid_o |-> (wire_credit_q != '0), clk_i, rst_ni)
  `TSY_ASSERT(a_tx_return_needs_credit, cxs_crdrtn_o |-> (wire_credit_q != '0), clk_i, rst_ni)
  `TSY_ASSERT(a_tx_credit_max, wire_credit_q <= (CXS_CREDIT_W + 1)'(CXS_MAX_CREDIT), clk_i, rst_ni)
  `TSY_ASSERT(a_tx_credit_model, !forced_q |-> (credit_q <= wire_credit_q[CXS_CREDIT_W-1:0]),
              clk_i, rst_ni)
  `TSY_ASSERT(a_tx_no_return_with_valid, !(cxs_crdrtn_o && cxs_valid_o), clk_i, rst_ni)
  `TSY_ASSERT(a_tx_return_only_deactivating, cxs_crdrtn_o |-> !cxs_activereq_o, clk_i, rst_ni)

  // Activation
  `TSY_ASSERT(a_tx_no_flit_before_ack, cxs_valid_o |-> (cxs_activereq_o && ack_seen_q), clk_i,
              rst_ni)
  `TSY_ASSERT(a_tx_ready_in_run, flit_ready_o |-> ((state_q == CXS_RUN) && (credit_q != '0)),
              clk_i, rst_ni)
  `TSY_ASSERT(a_tx_req_rise_from_stop, $rose(cxs_activereq_o) |-> ($past(state_q) == CXS_STOP),
              clk_i, rst_ni)
  `TSY_ASSERT(a_tx_stop_empty, ((state_q == CXS_STOP) && !forced_q) |-> (credit_q == '0), clk_i,
              rst_ni)

  // Peer as receiver: ACK falls only once every credit is back
  `TSY_ASSERT_IF(a_tx_peer_ack_fall_empty,
                 !force_stop_i && (state_q == CXS_DEACTIVATE) && !cxs_activeack_i,
                 (credit_q == '0) && !cxs_crdgnt_i, clk_i, rst_ni)

  // CXSCNTL format
  `TSY_ASSERT_IF(a_tx_start_packed, cxs_valid_o, cntl_view.start != 2'b10, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_end_packed, cxs_valid_o, cntl_view.end_ != 2'b10, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_enderror_with_end, cxs_valid_o,
                 (cntl_view.end_error & ~cntl_view.end_) == 2'b00, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_start_ptr_order, cxs_valid_o && (cntl_view.start == 2'b11),
                 cntl_view.start1_ptr > cntl_view.start0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_end_ptr_order, cxs_valid_o && (cntl_view.end_ == 2'b11),
                 cntl_view.end1_ptr > cntl_view.end0_ptr, clk_i, rst_ni)

  // Parity on the outputs
  `TSY_ASSERT(a_tx_datachk, cxs_datachk_o == datachk_of(cxs_data_o), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_tx_known, {cxs_valid_o, cxs_crdrtn_o, cxs_activereq_o, flit_ready_o}, clk_i,
                    rst_ni)
  `TSY_ASSERT_IF(a_tx_payload_known, cxs_valid_o, !$isunknown({cxs_data_o, cxs_cntl_o}), clk_i,
                 rst_ni)

  // Packer handshake: an offered flit stays until taken, unless the link is being taken down
  `TSY_ASSERT_IF(a_tx_flit_held, flit_valid_i && !flit_ready_o && !force_stop_i,
                 ##1 (force_stop_i || (flit_valid_i && $stable(flit_data_i) && $stable(flit_cntl_i)
                 )), clk_i, rst_ni)

  // Outputs low in reset
  a_tx_reset_low :
  assert property (@(posedge clk_i) !rst_ni |-> !(cxs_valid_o || cxs_crdrtn_o || cxs_activereq_o || flit_ready_o))
  else $error("%m: assertion a_tx_reset_low failed");

  // Nothing rises before the first edge with reset released
  a_tx_reset_edge :
  assert property (@(posedge clk_i) rst_ni && !$past(
      rst_ni
  ) |-> !(cxs_valid_o || cxs_crdrtn_o || cxs_activereq_o))
  else $error("%m: assertion a_tx_reset_edge failed");

  function automatic logic [CXS_DATACHK_W-1:0] datachk_of(logic [FLIT_W-1:0] data);
    for (int unsigned b = 0; b < CXS_DATACHK_W; b++) begin
      datachk_of[b] = ~^data[b*8+:8];
    end
  endfunction

  // Coverage
  `TSY_COVER(c_tx_credit_in_activate, (state_q == CXS_ACTIVATE) && cxs_crdgnt_i, clk_i, rst_ni)
  `TSY_COVER(c_tx_credit_full, credit_q == CREDIT_MAX, clk_i, rst_ni)
  `TSY_COVER(c_tx_grant_and_use, cxs_crdgnt_i && accept, clk_i, rst_ni)
`endif

endmodule
