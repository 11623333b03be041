// =============================================================================
// link_plane_agent.sv : link agent of the link plane tests
// =============================================================================

module link_plane_agent
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,

    // Per-link control and status
    input  logic           [      NUM_PORTS-1:0]      link_en_i,
    input  logic           [      NUM_PORTS-1:0]      link_req_i,
    input  logic           [      NUM_PORTS-1:0]      link_up_i,
    input  logic           [      NUM_PORTS-1:0]      link_deact_hint_i,
    input  logic           [DEACT_TIMEOUT_W-1:0]      deact_timeout_i,
    input  logic           [                7:0]      crd_idle_i,
    input  logic           [                7:0]      req_starve_i,
    output logic           [      NUM_PORTS-1:0]      link_ack_o,
    output logic           [      NUM_PORTS-1:0]      link_down_o,
    output logic           [      NUM_PORTS-1:0]      rx_empty_o,
    output logic           [      NUM_PORTS-1:0]      peer_deact_hint_o,
    output tsy_cxs_state_e [      NUM_PORTS-1:0]      tx_state_o,
    output tsy_cxs_state_e [      NUM_PORTS-1:0]      rx_state_o,
    output tsy_link_err_t  [      NUM_PORTS-1:0]      err_o,
    output logic           [      NUM_PORTS-1:0]      stat_flit_o,
    output logic           [      NUM_PORTS-1:0][6:0] stat_bytes_o,
    output logic           [      NUM_PORTS-1:0]      stat_crd_stall_o,

    // Local injection per class and delivery per credit queue
    input  logic     [NUM_CLS-1:0] inj_valid_i,
    output logic     [NUM_CLS-1:0] inj_ready_o,
    input  tsy_pkt_t [NUM_CLS-1:0] inj_pkt_i,
    output logic     [ NUM_CQ-1:0] dlv_valid_o,
    input  logic     [ NUM_CQ-1:0] dlv_ready_i,
    output tsy_pkt_t [ NUM_CQ-1:0] dlv_pkt_o,
    output logic                   staged_idle_o,

    // Second local sink of each request lane
    output logic     [NUM_LANES-1:0] dlv_req2_valid_o,
    input  logic     [NUM_LANES-1:0] dlv_req2_ready_i,
    output tsy_pkt_t [NUM_LANES-1:0] dlv_req2_pkt_o,

    // CXS interfaces, one element per port
    output logic [NUM_PORTS-1:0]                    cxs_tx_valid_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_validchk_o,
    output logic [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_tx_data_o,
    output logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_tx_datachk_o,
    output logic [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_tx_cntl_o,
    output logic [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_tx_cntlchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_crdgnt_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_crdgntchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_tx_crdrtn_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_crdrtnchk_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_activereq_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_activereqchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_activeack_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_activeackchk_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_deacthint_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_valid_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_validchk_i,
    input  logic [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_rx_data_i,
    input  logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_rx_datachk_i,
    input  logic [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_rx_cntl_i,
    input  logic [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_rx_cntlchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_rx_crdgnt_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_crdgntchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_crdrtn_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_crdrtnchk_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_activereq_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_activereqchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_rx_activeack_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_activeackchk_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_deacthint_o,

    // Header reads of each receive buffer, for the packing figure
    output logic [NUM_PORTS-1:0][39:0] hdr_reads_o
);

  // No parameters, so the simulator can build it once for all eight agents
  tsy_link_agent u_agent (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .link_en_i            (link_en_i),
      .link_req_i           (link_req_i),
      .link_up_i            (link_up_i),
      .link_deact_hint_i    (link_deact_hint_i),
      .deact_timeout_i      (deact_timeout_i),
      .crd_idle_i           (crd_idle_i),
      .req_starve_i         (req_starve_i),
      .link_ack_o           (link_ack_o),
      .link_down_o          (link_down_o),
      .rx_empty_o           (rx_empty_o),
      .peer_deact_hint_o    (peer_deact_hint_o),
      .tx_state_o           (tx_state_o),
      .rx_state_o           (rx_state_o),
      .err_o                (err_o),
      .stat_flit_o          (stat_flit_o),
      .stat_bytes_o         (stat_bytes_o),
      .stat_crd_stall_o     (stat_crd_stall_o),
      .inj_valid_i          (inj_valid_i),
      .inj_ready_o          (inj_ready_o),
      .inj_pkt_i            (inj_pkt_i),
      .dlv_valid_o          (dlv_valid_o),
      .dlv_ready_i          (dlv_ready_i),
      .dlv_pkt_o            (dlv_pkt_o),
      .staged_idle_o        (staged_idle_o),
      .dlv_req2_valid_o     (dlv_req2_valid_o),
      .dlv_req2_ready_i     (dlv_req2_ready_i),
      .dlv_req2_pkt_o       (dlv_req2_pkt_o),
      .cxs_tx_valid_o       (cxs_tx_valid_o),
      .cxs_tx_validchk_o    (cxs_tx_validchk_o),
      .cxs_tx_data_o        (cxs_tx_data_o),
      .cxs_tx_datachk_o     (cxs_tx_datachk_o),
      .cxs_tx_cntl_o        (cxs_tx_cntl_o),
      .cxs_tx_cntlchk_o     (cxs_tx_cntlchk_o),
      .cxs_tx_crdgnt_i      (cxs_tx_crdgnt_i),
      .cxs_tx_crdgntchk_i   (cxs_tx_crdgntchk_i),
      .cxs_tx_crdrtn_o      (cxs_tx_crdrtn_o),
      .cxs_tx_crdrtnchk_o   (cxs_tx_crdrtnchk_o),
      .cxs_tx_activereq_o   (cxs_tx_activereq_o),
      .cxs_tx_activereqchk_o(cxs_tx_activereqchk_o),
      .cxs_tx_activeack_i   (cxs_tx_activeack_i),
      .cxs_tx_activeackchk_i(cxs_tx_activeackchk_i),
      .cxs_tx_deacthint_i   (cxs_tx_deacthint_i),
      .cxs_rx_valid_i       (cxs_rx_valid_i),
      .cxs_rx_validchk_i    (cxs_rx_validchk_i),
      .cxs_rx_data_i        (cxs_rx_data_i),
      .cxs_rx_datachk_i     (cxs_rx_datachk_i),
      .cxs_rx_cntl_i        (cxs_rx_cntl_i),
      .cxs_rx_cntlchk_i     (cxs_rx_cntlchk_i),
      .cxs_rx_crdgnt_o      (cxs_rx_crdgnt_o),
      .cxs_rx_crdgntchk_o   (cxs_rx_crdgntchk_o),
      .cxs_rx_crdrtn_i      (cxs_rx_crdrtn_i),
      .cxs_rx_crdrtnchk_i   (cxs_rx_crdrtnchk_i),
      .cxs_rx_activereq_i   (cxs_rx_activereq_i),
      .cxs_rx_activereqchk_i(cxs_rx_activereqchk_i),
      .cxs_rx_activeack_o   (cxs_rx_activeack_o),
      .cxs_rx_activeackchk_o(cxs_rx_activeackchk_o),
      .cxs_rx_deacthint_o   (cxs_rx_deacthint_o)
  );

  // The count is read here, because the simulator builds this wrapper apart
  // from the testbench and a reference from outside cannot reach into it
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_probe
    assign hdr_reads_o[p] = u_agent.g_port[p].u_rx_buffer.hdr_read_count_q;
  end

endmodule
