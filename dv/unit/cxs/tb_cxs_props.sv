// =============================================================================
// tb_cxs_props.sv : CXS port rules as concurrent assertions
// =============================================================================

// Bound into tsy_cxs_port. These are the port-side rules of the bounded
// proof in dv/formal/cxs, stated on the pins with credit counts of their own.
// The proof's rules that need a legal peer (no parity or sequence error, no
// grant to a falling REQ, an empty landing buffer at ACK) are left to it,
// because the testbench injects exactly those faults.

module tb_cxs_props
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_en_i,

    input tsy_cxs_state_e tx_state_o,
    input tsy_cxs_state_e rx_state_o,
    input tsy_link_err_t  err_o,

    input logic                     cxs_tx_valid_o,
    input logic                     cxs_tx_validchk_o,
    input logic [       FLIT_W-1:0] cxs_tx_data_o,
    input logic [CXS_DATACHK_W-1:0] cxs_tx_datachk_o,
    input logic [   CXS_CNTL_W-1:0] cxs_tx_cntl_o,
    input logic [CXS_CNTLCHK_W-1:0] cxs_tx_cntlchk_o,
    input logic                     cxs_tx_crdgnt_i,
    input logic                     cxs_tx_crdrtn_o,
    input logic                     cxs_tx_crdrtnchk_o,
    input logic                     cxs_tx_activereq_o,
    input logic                     cxs_tx_activereqchk_o,
    input logic                     cxs_tx_activeack_i,

    input logic cxs_rx_valid_i,
    input logic cxs_rx_crdrtn_i,
    input logic cxs_rx_crdgnt_o,
    input logic cxs_rx_crdgntchk_o,
    input logic cxs_rx_activeack_o,
    input logic cxs_rx_activeackchk_o
);

  localparam int unsigned COUNT_W = 5;

  function automatic logic [CXS_CNTLCHK_W-1:0] cntl_parity(logic [CXS_CNTL_W-1:0] cntl);
    logic [CXS_CNTLCHK_W*8-1:0] padded;
    padded = (CXS_CNTLCHK_W * 8)'(cntl);
    for (int b = 0; b < CXS_CNTLCHK_W; b++) begin
      cntl_parity[b] = ~^padded[b*8+:8];
    end
  endfunction

  // ===========================================================================
  // Credits and handshake history, from the pins
  // ===========================================================================

  tsy_cxs_cntl_t             tx_cntl;
  logic          [COUNT_W-1:0] tx_credit_q;
  logic          [COUNT_W-1:0] rx_outstanding_q;
  logic                        tx_ack_seen_q;
  logic                        rx_ack_last_q;
  logic                        link_en_last_q;
  logic                        down_q;
  logic                        fatal;

  assign tx_cntl = cxs_tx_cntl_o;
  assign fatal   = err_o.out_of_sequence || err_o.deact_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_credit_q      <= '0;
      rx_outstanding_q <= '0;
      tx_ack_seen_q    <= 1'b0;
      rx_ack_last_q    <= 1'b0;
      link_en_last_q   <= 1'b0;
      down_q           <= 1'b0;
    end else begin
      if (!link_en_i) begin
        tx_credit_q      <= '0;
        rx_outstanding_q <= '0;
      end else begin
        tx_credit_q <= tx_credit_q + COUNT_W'(cxs_tx_crdgnt_i) - COUNT_W'(cxs_tx_valid_o)
                       - COUNT_W'(cxs_tx_crdrtn_o);
        rx_outstanding_q <= rx_outstanding_q + COUNT_W'(cxs_rx_crdgnt_o)
                            - COUNT_W'(cxs_rx_valid_i) - COUNT_W'(cxs_rx_crdrtn_i);
      end
      tx_ack_seen_q  <= cxs_tx_activereq_o && (tx_ack_seen_q || cxs_tx_activeack_i);
      rx_ack_last_q  <= cxs_rx_activeack_o;
      link_en_last_q <= link_en_i;
      down_q         <= link_en_i && (down_q || fatal);
    end
  end

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  a_tx_no_return_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cxs_tx_valid_o && cxs_tx_crdrtn_o))
  else $error("%m: CRDRTN with VALID");
  a_tx_flit_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_en_i && (cxs_tx_valid_o || cxs_tx_crdrtn_o) |-> tx_credit_q != '0)
  else $error("%m: flit or return without a credit");
  a_tx_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_credit_q <= COUNT_W'(CXS_MAX_CREDIT))
  else $error("%m: more than %0d credits held", CXS_MAX_CREDIT);
  a_tx_flit_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cxs_tx_valid_o |-> cxs_tx_activereq_o && tx_ack_seen_q)
  else $error("%m: VALID outside RUN");
  a_tx_return_deactivating :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cxs_tx_crdrtn_o |-> !cxs_tx_activereq_o)
  else $error("%m: CRDRTN while REQ is high");
  a_tx_cntl_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cxs_tx_valid_o |-> (tx_cntl.start != 2'b10) && (tx_cntl.end_ != 2'b10)
                                      && ((tx_cntl.end_error & ~tx_cntl.end_) == '0)
                                      && ((tx_cntl.start != 2'b11)
                                          || (tx_cntl.start1_ptr > tx_cntl.start0_ptr))
                                      && ((tx_cntl.end_ != 2'b11)
                                          || (tx_cntl.end1_ptr > tx_cntl.end0_ptr)))
  else $error("%m: illegal CXSCNTL %h", cxs_tx_cntl_o);
  a_tx_check_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cxs_tx_validchk_o == !cxs_tx_valid_o)
                   && (cxs_tx_crdrtnchk_o == !cxs_tx_crdrtn_o)
                   && (cxs_tx_activereqchk_o == !cxs_tx_activereq_o))
  else $error("%m: control check bit wrong");
  a_tx_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cxs_tx_valid_o |-> (cxs_tx_datachk_o == odd_byte_parity(cxs_tx_data_o))
                                      && (cxs_tx_cntlchk_o == cntl_parity(cxs_tx_cntl_o)))
  else $error("%m: data or control parity wrong");
  a_tx_state_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((tx_state_o == CXS_ACTIVATE) || (tx_state_o == CXS_RUN)) == cxs_tx_activereq_o)
  else $error("%m: TX state and REQ disagree");

  // ===========================================================================
  // Receiver
  // ===========================================================================

  a_rx_grant_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cxs_rx_crdgnt_o |-> cxs_rx_activeack_o)
  else $error("%m: grant without ACK");
  a_rx_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_outstanding_q <= COUNT_W'(CXS_MAX_CREDIT))
  else $error("%m: more than %0d credits outstanding", CXS_MAX_CREDIT);
  a_rx_ack_fall_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_ack_last_q && !cxs_rx_activeack_o && link_en_last_q && !down_q && !fatal
                   |-> rx_outstanding_q == '0)
  else $error("%m: ACK fell with %0d credits outstanding", rx_outstanding_q);
  a_rx_check_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cxs_rx_crdgntchk_o == !cxs_rx_crdgnt_o)
                   && (cxs_rx_activeackchk_o == !cxs_rx_activeack_o))
  else $error("%m: control check bit wrong");
  a_rx_state_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((rx_state_o == CXS_RUN) || (rx_state_o == CXS_DEACTIVATE)) == cxs_rx_activeack_o)
  else $error("%m: RX state and ACK disagree");

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !(cxs_tx_valid_o || cxs_tx_crdrtn_o
                                                  || cxs_tx_activereq_o || cxs_rx_crdgnt_o
                                                  || cxs_rx_activeack_o))
  else $error("%m: output high in reset");

endmodule
