// =============================================================================
// tsy_cxs_port.sv : CXS port with one transmitter and one receiver
// =============================================================================

`include "tsy_assert.svh"

module tsy_cxs_port
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control from the register file
    input logic                       link_en_i,
    input logic                       tx_active_req_i,
    input logic                       rx_deact_hint_i,
    input logic [DEACT_TIMEOUT_W-1:0] deact_timeout_i,

    // Status
    output tsy_cxs_state_e tx_state_o,
    output tsy_cxs_state_e rx_state_o,
    output logic           tx_deact_hint_o,
    output logic           halt_o,
    output tsy_link_err_t  err_o,

    // TX flits from the flit packer
    input  logic                       tx_flit_valid_i,
    output logic                       tx_flit_ready_o,
    input  logic          [FLIT_W-1:0] tx_flit_data_i,
    input  tsy_cxs_cntl_t              tx_flit_cntl_i,

    // RX flits to the receive buffer
    output logic                                rx_flit_valid_o,
    output logic          [         FLIT_W-1:0] rx_flit_data_o,
    output tsy_cxs_cntl_t                       rx_flit_cntl_o,
    output logic          [CHUNKS_PER_FLIT-1:0] rx_flit_chunk_perr_o,
    output logic                                rx_flit_cntl_perr_o,
    input  logic                                rx_slot_free_i,

    // CXS TX interface
    output logic                     cxs_tx_valid_o,
    output logic                     cxs_tx_validchk_o,
    output logic [       FLIT_W-1:0] cxs_tx_data_o,
    output logic [CXS_DATACHK_W-1:0] cxs_tx_datachk_o,
    output logic [   CXS_CNTL_W-1:0] cxs_tx_cntl_o,
    output logic [CXS_CNTLCHK_W-1:0] cxs_tx_cntlchk_o,
    input  logic                     cxs_tx_crdgnt_i,
    input  logic                     cxs_tx_crdgntchk_i,
    output logic                     cxs_tx_crdrtn_o,
    output logic                     cxs_tx_crdrtnchk_o,
    output logic                     cxs_tx_activereq_o,
    output logic                     cxs_tx_activereqchk_o,
    input  logic                     cxs_tx_activeack_i,
    input  logic                     cxs_tx_activeackchk_i,
    input  logic                     cxs_tx_deacthint_i,

    // CXS RX interface
    input  logic                     cxs_rx_valid_i,
    input  logic                     cxs_rx_validchk_i,
    input  logic [       FLIT_W-1:0] cxs_rx_data_i,
    input  logic [CXS_DATACHK_W-1:0] cxs_rx_datachk_i,
    input  logic [   CXS_CNTL_W-1:0] cxs_rx_cntl_i,
    input  logic [CXS_CNTLCHK_W-1:0] cxs_rx_cntlchk_i,
    output logic                     cxs_rx_crdgnt_o,
    output logic                     cxs_rx_crdgntchk_o,
    input  logic                     cxs_rx_crdrtn_i,
    input  logic                     cxs_rx_crdrtnchk_i,
    input  logic                     cxs_rx_activereq_i,
    input  logic                     cxs_rx_activereqchk_i,
    output logic                     cxs_rx_activeack_o,
    output logic                     cxs_rx_activeackchk_o,
    output logic                     cxs_rx_deacthint_o
);

  logic halt_q;
  logic tx_force_stop;
  logic rx_force_stop;
  logic tx_fatal;
  logic rx_fatal;
  logic tx_out_of_sequence;
  logic rx_out_of_sequence;
  logic tx_deact_timeout;
  logic rx_deact_timeout;
  logic [CXS_CTRL_CHECKS-1:0] tx_ctrl_parity;
  logic [CXS_CTRL_CHECKS-1:0] rx_ctrl_parity;
  logic rx_cntl_parity;

  // ===========================================================================
  // Link halt
  // ===========================================================================

  // A fatal event in either direction holds both in STOP until the link enable is cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= link_en_i && (halt_q || tx_fatal || rx_fatal);
    end
  end

  assign tx_force_stop = !link_en_i || halt_q;
  assign rx_force_stop = !link_en_i || halt_q;
  assign halt_o        = halt_q;

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  tsy_cxs_tx u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .force_stop_i      (tx_force_stop),
      .active_req_i      (tx_active_req_i),
      .deact_timeout_i   (deact_timeout_i),
      .state_o           (tx_state_o),
      .deact_hint_o      (tx_deact_hint_o),
      .fatal_o           (tx_fatal),
      .out_of_sequence_o (tx_out_of_sequence),
      .deact_timeout_o   (tx_deact_timeout),
      .ctrl_parity_o     (tx_ctrl_parity),
      .flit_valid_i      (tx_flit_valid_i),
      .flit_ready_o      (tx_flit_ready_o),
      .flit_data_i       (tx_flit_data_i),
      .flit_cntl_i       (tx_flit_cntl_i),
      .cxs_valid_o       (cxs_tx_valid_o),
      .cxs_validchk_o    (cxs_tx_validchk_o),
      .cxs_data_o        (cxs_tx_data_o),
      .cxs_datachk_o     (cxs_tx_datachk_o),
      .cxs_cntl_o        (cxs_tx_cntl_o),
      .cxs_cntlchk_o     (cxs_tx_cntlchk_o),
      .cxs_crdgnt_i      (cxs_tx_crdgnt_i),
      .cxs_crdgntchk_i   (cxs_tx_crdgntchk_i),
      .cxs_crdrtn_o      (cxs_tx_crdrtn_o),
      .cxs_crdrtnchk_o   (cxs_tx_crdrtnchk_o),
      .cxs_activereq_o   (cxs_tx_activereq_o),
      .cxs_activereqchk_o(cxs_tx_activereqchk_o),
      .cxs_activeack_i   (cxs_tx_activeack_i),
      .cxs_activeackchk_i(cxs_tx_activeackchk_i),
      .cxs_deacthint_i   (cxs_tx_deacthint_i)
  );

  // ===========================================================================
  // Receiver
  // ===========================================================================

  tsy_cxs_rx u_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .force_stop_i      (rx_force_stop),
      .deact_hint_i      (rx_deact_hint_i),
      .deact_timeout_i   (deact_timeout_i),
      .state_o           (rx_state_o),
      .fatal_o           (rx_fatal),
      .out_of_sequence_o (rx_out_of_sequence),
      .deact_timeout_o   (rx_deact_timeout),
      .ctrl_parity_o     (rx_ctrl_parity),
      .cntl_parity_o     (rx_cntl_parity),
      .flit_valid_o      (rx_flit_valid_o),
      .flit_data_o       (rx_flit_data_o),
      .flit_cntl_o       (rx_flit_cntl_o),
      .flit_chunk_perr_o (rx_flit_chunk_perr_o),
      .flit_cntl_perr_o  (rx_flit_cntl_perr_o),
      .slot_free_i       (rx_slot_free_i),
      .cxs_valid_i       (cxs_rx_valid_i),
      .cxs_validchk_i    (cxs_rx_validchk_i),
      .cxs_data_i        (cxs_rx_data_i),
      .cxs_datachk_i     (cxs_rx_datachk_i),
      .cxs_cntl_i        (cxs_rx_cntl_i),
      .cxs_cntlchk_i     (cxs_rx_cntlchk_i),
      .cxs_crdgnt_o      (cxs_rx_crdgnt_o),
      .cxs_crdgntchk_o   (cxs_rx_crdgntchk_o),
      .cxs_crdrtn_i      (cxs_rx_crdrtn_i),
      .cxs_crdrtnchk_i   (cxs_rx_crdrtnchk_i),
      .cxs_activereq_i   (cxs_rx_activereq_i),
      .cxs_activereqchk_i(cxs_rx_activereqchk_i),
      .cxs_activeack_o   (cxs_rx_activeack_o),
      .cxs_activeackchk_o(cxs_rx_activeackchk_o),
      .cxs_deacthint_o   (cxs_rx_deacthint_o)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================

  // Events of both directions
  always_comb begin
    err_o                 = '0;
    err_o.out_of_sequence = LINK_SEQUENCE_W'($countones({tx_out_of_sequence, rx_out_of_sequence}));
    err_o.deact_timeout   = LINK_TIMEOUT_W'($countones({tx_deact_timeout, rx_deact_timeout}));
    err_o.ctrl_parity     = LINK_CTRL_PARITY_W'($countones({tx_ctrl_parity, rx_ctrl_parity}));
    err_o.cntl_parity     = rx_cntl_parity;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_port_halt_stops_tx, $past(halt_q) |-> (tx_state_o == CXS_STOP), clk_i, rst_ni)
  `TSY_ASSERT(a_port_halt_stops_rx, $past(halt_q) |-> (rx_state_o == CXS_STOP), clk_i, rst_ni)
  `TSY_ASSERT(a_port_disabled_quiet,
              !$past(link_en_i)
              |-> !(cxs_tx_activereq_o || cxs_rx_activeack_o || cxs_rx_crdgnt_o || cxs_tx_valid_o),
              clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_port_err_known, err_o, clk_i, rst_ni)
  `TSY_ASSERT(a_port_err_bound, link_err_bounded(err_o), clk_i, rst_ni)

endmodule
