// =============================================================================
// fv_cxs_port.sv : CXS port rules against a legal peer
// =============================================================================

module fv_cxs_port
  import tsy_pkg::*;
(
    input logic clk_i,

    // Software and packer, free
    input logic                  link_en_i,
    input logic                  tx_active_req_i,
    input logic                  rx_deact_hint_i,
    input logic [           3:0] deact_timeout_i,
    input logic                  tx_flit_valid_i,
    input logic [    FLIT_W-1:0] tx_flit_data_i,
    input logic [CXS_CNTL_W-1:0] tx_flit_cntl_i,

    // Choices of the peer, free
    input logic                  peer_ack_rise_i,
    input logic                  peer_grant_i,
    input logic                  peer_req_rise_i,
    input logic                  peer_req_fall_i,
    input logic                  peer_send_i,
    input logic [    FLIT_W-1:0] peer_data_i,
    input logic [CXS_CNTL_W-1:0] peer_cntl_i,
    input logic                  peer_slot_free_i,
    input logic                  peer_skew_i
);

  // ===========================================================================
  // Reset and constants
  // ===========================================================================

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic skew_q = 1'b0;
  logic [3:0] timeout_q = 4'd0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      skew_q    <= peer_skew_i;
      timeout_q <= deact_timeout_i;
    end
  end

  assign rst_n = started_q;

  // Software keeps the link disabled long enough for a stale REQ to leave the synchronizer
  logic       link_en;
  logic [2:0] link_low_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      link_en    <= 1'b0;
      link_low_q <= '0;
    end else begin
      link_en    <= link_en_i && (link_en || (link_low_q >= 3'd4));
      link_low_q <= link_en ? 3'd0 : ((link_low_q == 3'd7) ? 3'd7 : link_low_q + 3'd1);
    end
  end

  // Packer flits keep CXSCNTL legal
  function automatic tsy_cxs_cntl_t legal_cntl(logic [CXS_CNTL_W-1:0] raw);
    tsy_cxs_cntl_t c;
    c = raw;
    if (c.start == 2'b10) c.start = 2'b01;
    if (c.end_ == 2'b10) c.end_ = 2'b01;
    c.end_error = c.end_error & c.end_;
    if (c.start == 2'b11 && c.start1_ptr <= c.start0_ptr) c.start = 2'b01;
    if (c.end_ == 2'b11 && c.end1_ptr <= c.end0_ptr) begin
      c.end_      = 2'b01;
      c.end_error = c.end_error & 2'b01;
    end
    return c;
  endfunction

  function automatic logic [CXS_DATACHK_W-1:0] data_parity(logic [FLIT_W-1:0] data);
    for (int b = 0; b < CXS_DATACHK_W; b++) data_parity[b] = ~^data[b*8+:8];
  endfunction

  function automatic logic [CXS_CNTLCHK_W-1:0] cntl_parity(logic [CXS_CNTL_W-1:0] cntl);
    logic [CXS_CNTLCHK_W*8-1:0] padded;
    padded = (CXS_CNTLCHK_W * 8)'(cntl);
    for (int b = 0; b < CXS_CNTLCHK_W; b++) cntl_parity[b] = ~^padded[b*8+:8];
  endfunction

  // ===========================================================================
  // Port under proof
  // ===========================================================================

  tsy_cxs_state_e                       tx_state;
  tsy_cxs_state_e                       rx_state;
  logic                                 tx_hint_seen;
  tsy_link_err_t                        err;
  logic                                 tx_ready;
  logic                                 rx_valid;
  logic           [         FLIT_W-1:0] rx_data;
  tsy_cxs_cntl_t                        rx_cntl;
  logic           [CHUNKS_PER_FLIT-1:0] rx_chunk_perr;
  logic                                 rx_cntl_perr;
  logic                                 slot_free;

  logic                                 tx_valid;
  logic                                 tx_validchk;
  logic           [         FLIT_W-1:0] tx_data;
  logic           [  CXS_DATACHK_W-1:0] tx_datachk;
  logic           [     CXS_CNTL_W-1:0] tx_cntl;
  logic           [  CXS_CNTLCHK_W-1:0] tx_cntlchk;
  logic                                 tx_crdrtn;
  logic                                 tx_crdrtnchk;
  logic                                 tx_req;
  logic                                 tx_reqchk;
  logic                                 rx_grant;
  logic                                 rx_grantchk;
  logic                                 rx_ack;
  logic                                 rx_ackchk;
  logic                                 rx_hint;

  // Peer signals into the port
  logic                                 peer_rx_ack_q;
  logic                                 peer_rx_grant_q;
  logic                                 peer_tx_req_q;
  logic                                 peer_tx_req_last_q;
  logic                                 peer_tx_valid_q;
  logic           [         FLIT_W-1:0] peer_tx_data_q;
  logic           [     CXS_CNTL_W-1:0] peer_tx_cntl_q;
  logic                                 peer_tx_crdrtn_q;
  logic                                 peer_reqchk;

  assign peer_reqchk = skew_q ? ~peer_tx_req_last_q : ~peer_tx_req_q;

  tsy_cxs_port dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .link_en_i            (link_en),
      .tx_active_req_i      (tx_active_req_i),
      .rx_deact_hint_i      (rx_deact_hint_i),
      .deact_timeout_i      (DEACT_TIMEOUT_W'(timeout_q)),
      .tx_state_o           (tx_state),
      .rx_state_o           (rx_state),
      .tx_deact_hint_o      (tx_hint_seen),
      .err_o                (err),
      .tx_flit_valid_i      (tx_flit_valid_i),
      .tx_flit_ready_o      (tx_ready),
      .tx_flit_data_i       (tx_flit_data_i),
      .tx_flit_cntl_i       (legal_cntl(tx_flit_cntl_i)),
      .rx_flit_valid_o      (rx_valid),
      .rx_flit_data_o       (rx_data),
      .rx_flit_cntl_o       (rx_cntl),
      .rx_flit_chunk_perr_o (rx_chunk_perr),
      .rx_flit_cntl_perr_o  (rx_cntl_perr),
      .rx_slot_free_i       (slot_free),
      .cxs_tx_valid_o       (tx_valid),
      .cxs_tx_validchk_o    (tx_validchk),
      .cxs_tx_data_o        (tx_data),
      .cxs_tx_datachk_o     (tx_datachk),
      .cxs_tx_cntl_o        (tx_cntl),
      .cxs_tx_cntlchk_o     (tx_cntlchk),
      .cxs_tx_crdgnt_i      (peer_rx_grant_q),
      .cxs_tx_crdgntchk_i   (~peer_rx_grant_q),
      .cxs_tx_crdrtn_o      (tx_crdrtn),
      .cxs_tx_crdrtnchk_o   (tx_crdrtnchk),
      .cxs_tx_activereq_o   (tx_req),
      .cxs_tx_activereqchk_o(tx_reqchk),
      .cxs_tx_activeack_i   (peer_rx_ack_q),
      .cxs_tx_activeackchk_i(~peer_rx_ack_q),
      .cxs_tx_deacthint_i   (1'b0),
      .cxs_rx_valid_i       (peer_tx_valid_q),
      .cxs_rx_validchk_i    (~peer_tx_valid_q),
      .cxs_rx_data_i        (peer_tx_data_q),
      .cxs_rx_datachk_i     (data_parity(peer_tx_data_q)),
      .cxs_rx_cntl_i        (peer_tx_cntl_q),
      .cxs_rx_cntlchk_i     (cntl_parity(peer_tx_cntl_q)),
      .cxs_rx_crdgnt_o      (rx_grant),
      .cxs_rx_crdgntchk_o   (rx_grantchk),
      .cxs_rx_crdrtn_i      (peer_tx_crdrtn_q),
      .cxs_rx_crdrtnchk_i   (~peer_tx_crdrtn_q),
      .cxs_rx_activereq_i   (peer_tx_req_q),
      .cxs_rx_activereqchk_i(peer_reqchk),
      .cxs_rx_activeack_o   (rx_ack),
      .cxs_rx_activeackchk_o(rx_ackchk),
      .cxs_rx_deacthint_o   (rx_hint)
  );

  // ===========================================================================
  // Peer receiver, facing the port transmitter
  // ===========================================================================

  // Software disables both ends together, so the peer is held in STOP while link_en_i is low
  logic [4:0] peer_rx_out_q;
  logic [4:0] peer_rx_out_d;
  logic       peer_rx_ack_d;
  logic       peer_rx_grant_d;

  always_comb begin
    peer_rx_out_d = peer_rx_out_q + 5'(peer_rx_grant_q) - 5'(tx_valid) - 5'(tx_crdrtn);
    peer_rx_ack_d = peer_rx_ack_q;
    if (!peer_rx_ack_q && tx_req && peer_ack_rise_i) peer_rx_ack_d = 1'b1;
    if (peer_rx_ack_q && !tx_req && peer_rx_out_d == 5'd0) peer_rx_ack_d = 1'b0;
    peer_rx_grant_d = peer_rx_ack_d && tx_req && peer_grant_i && (peer_rx_out_d < 5'd15);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || !link_en) begin
      peer_rx_out_q   <= '0;
      peer_rx_ack_q   <= 1'b0;
      peer_rx_grant_q <= 1'b0;
    end else begin
      peer_rx_out_q   <= peer_rx_out_d;
      peer_rx_ack_q   <= peer_rx_ack_d;
      peer_rx_grant_q <= peer_rx_grant_d;
    end
  end

  // ===========================================================================
  // Peer transmitter, facing the port receiver
  // ===========================================================================

  logic [4:0] peer_tx_credit_q;
  logic [4:0] peer_tx_credit_d;
  logic       peer_tx_ack_seen_q;
  logic       peer_tx_dead_q;
  logic [1:0] peer_tx_low_q;
  logic       peer_send;
  logic       peer_return;

  assign peer_send   = peer_tx_req_q && peer_tx_ack_seen_q && rx_ack && !peer_tx_dead_q &&
                       peer_send_i && (peer_tx_credit_q != '0);
  assign peer_return = !peer_tx_req_q && rx_ack && !peer_tx_dead_q && (peer_tx_credit_q != '0);

  always_comb begin
    peer_tx_credit_d = peer_tx_credit_q + 5'(rx_grant) - 5'(peer_send) - 5'(peer_return);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || !link_en) begin
      peer_tx_req_q      <= 1'b0;
      peer_tx_req_last_q <= 1'b0;
      peer_tx_credit_q   <= '0;
      peer_tx_ack_seen_q <= 1'b0;
      peer_tx_dead_q     <= 1'b0;
      peer_tx_low_q      <= '0;
      peer_tx_valid_q    <= 1'b0;
      peer_tx_crdrtn_q   <= 1'b0;
      peer_tx_data_q     <= '0;
      peer_tx_cntl_q     <= '0;
    end else begin
      peer_tx_req_last_q <= peer_tx_req_q;
      peer_tx_credit_q <= peer_tx_credit_d;
      peer_tx_valid_q <= peer_send;
      peer_tx_crdrtn_q <= peer_return;
      peer_tx_data_q <= peer_data_i;
      peer_tx_cntl_q <= legal_cntl(peer_cntl_i);
      peer_tx_low_q      <= peer_tx_req_q ? 2'd0 : ((peer_tx_low_q == 2'd3) ? 2'd3 : peer_tx_low_q + 2'd1);

      // ACK dropped under a live request: the port was forced down, stay quiet until disabled
      if (peer_tx_req_q && peer_tx_ack_seen_q && !rx_ack) peer_tx_dead_q <= 1'b1;

      if (!peer_tx_req_q && !rx_ack && (peer_tx_low_q >= 2'd2) && peer_req_rise_i && !peer_tx_dead_q) begin
        peer_tx_req_q <= 1'b1;
      end else if (peer_tx_req_q && peer_tx_ack_seen_q && peer_req_fall_i && !peer_send) begin
        peer_tx_req_q <= 1'b0;
      end
      peer_tx_ack_seen_q <= peer_tx_req_q && (peer_tx_ack_seen_q || rx_ack);
    end
  end

  // Landing buffer of the receive side
  logic [4:0] landing_q;

  assign slot_free = peer_slot_free_i && (landing_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      landing_q <= '0;
    end else begin
      landing_q <= landing_q + 5'(rx_valid) - 5'(slot_free);
    end
  end

  // ===========================================================================
  // Observers
  // ===========================================================================

  logic tx_ack_seen_q;
  logic req_delay1_q;
  logic req_delay2_q;
  logic req_delay3_q;
  logic rx_ack_last_q;
  logic link_en_last_q;
  logic down_q;
  logic fatal_now;

  assign fatal_now = err.out_of_sequence || err.deact_timeout;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tx_ack_seen_q  <= 1'b0;
      req_delay1_q   <= 1'b0;
      req_delay2_q   <= 1'b0;
      req_delay3_q   <= 1'b0;
      rx_ack_last_q  <= 1'b0;
      link_en_last_q <= 1'b0;
      down_q         <= 1'b0;
    end else begin
      tx_ack_seen_q  <= tx_req && (tx_ack_seen_q || peer_rx_ack_q);
      req_delay1_q   <= peer_tx_req_q;
      req_delay2_q   <= req_delay1_q;
      req_delay3_q   <= req_delay2_q;
      rx_ack_last_q  <= rx_ack;
      link_en_last_q <= link_en;
      down_q         <= link_en && (down_q || fatal_now);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      // Outputs low in reset
      a_reset_quiet :
      assert (!(tx_valid || tx_crdrtn || tx_req || rx_grant || rx_ack || rx_hint || tx_ready || rx_valid));
    end else begin
      // Transmitter
      a_tx_no_return_with_valid : assert (!(tx_valid && tx_crdrtn));
      a_tx_flit_needs_credit : assert (!(tx_valid || tx_crdrtn) || (peer_rx_out_q != '0));
      a_tx_credit_max : assert (peer_rx_out_q <= 5'd15);
      a_tx_flit_in_run : assert (!tx_valid || (tx_req && tx_ack_seen_q));
      a_tx_return_deactivating : assert (!tx_crdrtn || !tx_req);
      a_tx_start_packed : assert (!tx_valid || (tx_cntl[1:0] != 2'b10));
      a_tx_end_packed : assert (!tx_valid || (tx_cntl[7:6] != 2'b10));
      a_tx_enderror_end : assert (!tx_valid || ((tx_cntl[9:8] & ~tx_cntl[7:6]) == 2'b00));
      a_tx_start_order :
      assert (!tx_valid || (tx_cntl[1:0] != 2'b11) || (tx_cntl[5:4] > tx_cntl[3:2]));
      a_tx_end_order :
      assert (!tx_valid || (tx_cntl[7:6] != 2'b11) || (tx_cntl[17:14] > tx_cntl[13:10]));
      a_tx_validchk : assert (tx_validchk == ~tx_valid);
      a_tx_crdrtnchk : assert (tx_crdrtnchk == ~tx_crdrtn);
      a_tx_reqchk : assert (tx_reqchk == ~tx_req);
      a_tx_datachk : assert (!tx_valid || (tx_datachk == data_parity(tx_data)));
      a_tx_cntlchk : assert (!tx_valid || (tx_cntlchk == cntl_parity(tx_cntl)));

      // Receiver
      a_rx_grant_with_ack : assert (!rx_grant || rx_ack);
      a_rx_no_grant_req_low : assert (!rx_grant || req_delay3_q);
      a_rx_outstanding_max : assert (peer_tx_credit_q <= 5'd15);
      a_rx_ack_fall_empty :
      assert (!(rx_ack_last_q && !rx_ack && link_en_last_q && !down_q && !fatal_now) ||
                                   (peer_tx_credit_q == '0));
      a_rx_ack_rise_empty : assert (!(!rx_ack_last_q && rx_ack) || (landing_q == '0));
      a_rx_landing_bound : assert (landing_q <= 5'd15);
      a_rx_grantchk : assert (rx_grantchk == ~rx_grant);
      a_rx_ackchk : assert (rx_ackchk == ~rx_ack);
      a_rx_clean_flit : assert (!rx_valid || ((rx_chunk_perr == '0) && !rx_cntl_perr));

      // A legal peer, with REQCHK up to a cycle late, never causes a sequence or parity error
      a_no_sequence_error : assert (!err.out_of_sequence);
      a_no_parity_error : assert (!(err.ctrl_parity || err.cntl_parity));

      // States follow the handshake wires
      a_tx_state_req : assert (((tx_state == CXS_ACTIVATE) || (tx_state == CXS_RUN)) == tx_req);
      a_rx_state_ack : assert (((rx_state == CXS_RUN) || (rx_state == CXS_DEACTIVATE)) == rx_ack);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      c_tx_flit : cover (tx_valid);
      c_tx_return : cover (tx_crdrtn);
      c_rx_flit : cover (rx_valid);
      c_rx_deactivate : cover (rx_state == CXS_DEACTIVATE);
      c_timeout : cover (err.deact_timeout);
      c_tx_credits_full : cover (peer_rx_out_q == 5'd15);
      c_rx_credits_full : cover (peer_tx_credit_q == 5'd15);
    end
  end

endmodule
