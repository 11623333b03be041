// =============================================================================
// tsy_link_agent.sv : three CXS links around the router
// =============================================================================

`include "tsy_assert.svh"

module tsy_link_agent
  import tsy_pkg::*;
#(
    // Local sinks in use per request lane, 1 leaves the second sinks idle
    parameter int unsigned REQ_SINKS = LANE_SINKS
) (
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
    output logic [NUM_PORTS-1:0]                    cxs_rx_deacthint_o
);

  // ===========================================================================
  // Between the units
  // ===========================================================================

  // Router and receive buffers
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_valid;
  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pkt;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pop;

  // Router and packers
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_valid;
  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] tx_pkt;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_ready;
  logic     [NUM_PORTS-1:0]             port_up;

  // Quiesce
  logic                                 inj_idle;
  logic     [NUM_PORTS-1:0]             packer_idle;

  // Credit idle limit, registered like the presence of a port
  logic     [          7:0]             crd_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_idle_q <= '0;
    end else begin
      crd_idle_q <= crd_idle_i;
    end
  end

  // ===========================================================================
  // Router
  // ===========================================================================

  tsy_router #(
      .REQ_SINKS(REQ_SINKS)
  ) u_router (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .port_up_i       (port_up),
      .rx_valid_i      (rx_valid),
      .rx_pkt_i        (rx_pkt),
      .rx_pop_o        (rx_pop),
      .tx_valid_o      (tx_valid),
      .tx_pkt_o        (tx_pkt),
      .tx_ready_i      (tx_ready),
      .inj_valid_i     (inj_valid_i),
      .inj_ready_o     (inj_ready_o),
      .inj_pkt_i       (inj_pkt_i),
      .inj_idle_o      (inj_idle),
      .dlv_valid_o     (dlv_valid_o),
      .dlv_ready_i     (dlv_ready_i),
      .dlv_pkt_o       (dlv_pkt_o),
      .dlv_req2_valid_o(dlv_req2_valid_o),
      .dlv_req2_ready_i(dlv_req2_ready_i),
      .dlv_req2_pkt_o  (dlv_req2_pkt_o)
  );

  // Idle also waits for every packet sent to leave the peer, and for the own
  // receive buffers to empty, so that nothing is on a link when all report idle
  assign staged_idle_o = inj_idle && (packer_idle == '1) && (rx_empty_o == '1);

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // CXS port and packer
    logic                                tx_flit_valid;
    logic                                tx_flit_ready;
    logic          [         FLIT_W-1:0] tx_flit_data;
    tsy_cxs_cntl_t                       tx_flit_cntl;
    logic                                tx_packet_open;

    // CXS port and receive buffer
    logic                                rx_flit_valid;
    logic          [         FLIT_W-1:0] rx_flit_data;
    tsy_cxs_cntl_t                       rx_flit_cntl;
    logic          [CHUNKS_PER_FLIT-1:0] rx_flit_chunk_perr;
    logic                                rx_flit_cntl_perr;
    logic                                rx_slot_free;

    // Receive buffer and packer
    tsy_crd_cnt_t                        rtn_owed;
    tsy_crd_cnt_t                        rtn_taken;
    logic                                peer_crd_valid;
    tsy_crd_cnt_t                        peer_crd;
    logic                                peer_init_valid;
    tsy_crd_init_t                       peer_init;
    logic                                peer_up;

    // Status
    logic                                cxs_halt;
    tsy_link_err_t                       cxs_err;
    tsy_link_err_t                       rxb_err;
    logic                                link_down_req;

    // Link control
    logic fault_d, fault_q;
    logic link_en;
    logic present;
    logic port_up_q;
    logic tx_active_req;
    logic both_run;
    logic lc_up_req;
    logic link_down_d, link_down_q;

    // ---------------------------------------------------------------------------
    // Link control
    // ---------------------------------------------------------------------------

    // A fatal receive error holds the link off until software clears link_en
    always_comb begin
      fault_d = fault_q;
      if (!link_en_i[p]) begin
        fault_d = 1'b0;
      end else if (link_down_req) begin
        fault_d = 1'b1;
      end
    end

    assign link_en       = link_en_i[p] && !fault_q;
    // A port disabled by software, held down by a receive fault or halted by
    // a link error is absent. Its router copies are dropped, the packer
    // discards what it had staged, and the receive buffer drops a packet left
    // half received, so no head of another port waits on it.
    assign present       = link_en && !cxs_halt;

    // The router and the packer see the presence a cycle late, which keeps the
    // control register off the packer's credit return path. Copies taken in
    // that cycle are discarded with the rest of the staging. The packer takes
    // the presence before the register and holds a copy of its own.
    assign port_up[p]    = port_up_q;
    assign both_run      = (tx_state_o[p] == CXS_RUN) && (rx_state_o[p] == CXS_RUN);
    assign lc_up_req     = link_req_i[p] && both_run;

    // Deactivation waits for the end of a packet that straddles into the next flit
    assign tx_active_req = link_req_i[p] || tx_packet_open;

    // The port states lag the enable by a cycle, so the acknowledge is gated
    // with it. A fault or a cleared LINK_EN then drops LINK_ACK at once.
    assign link_ack_o[p] = link_en && both_run && peer_up;

    always_comb begin
      link_down_d = link_down_q;
      if (!link_en || !both_run) begin
        link_down_d = 1'b1;
      end else if (link_ack_o[p]) begin
        link_down_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fault_q     <= 1'b0;
        link_down_q <= 1'b1;
        port_up_q   <= 1'b0;
      end else begin
        fault_q     <= fault_d;
        link_down_q <= link_down_d;
        port_up_q   <= present;
      end
    end

    assign link_down_o[p] = link_down_q;

    // Report code 0x01 from the CXS receiver alone. The receive buffer sees
    // the same bad flit a few cycles later and would count it a second time.
    always_comb begin
      err_o[p]                 = rxb_err;
      err_o[p].cntl_parity     = cxs_err.cntl_parity;
      err_o[p].ctrl_parity     = cxs_err.ctrl_parity;
      err_o[p].out_of_sequence = cxs_err.out_of_sequence;
      err_o[p].deact_timeout   = cxs_err.deact_timeout;
    end

    // ---------------------------------------------------------------------------
    // CXS port
    // ---------------------------------------------------------------------------

    tsy_cxs_port u_cxs_port (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .link_en_i            (link_en),
        .tx_active_req_i      (tx_active_req),
        .rx_deact_hint_i      (link_deact_hint_i[p]),
        .deact_timeout_i      (deact_timeout_i),
        .tx_state_o           (tx_state_o[p]),
        .rx_state_o           (rx_state_o[p]),
        .tx_deact_hint_o      (peer_deact_hint_o[p]),
        .halt_o               (cxs_halt),
        .err_o                (cxs_err),
        .tx_flit_valid_i      (tx_flit_valid),
        .tx_flit_ready_o      (tx_flit_ready),
        .tx_flit_data_i       (tx_flit_data),
        .tx_flit_cntl_i       (tx_flit_cntl),
        .rx_flit_valid_o      (rx_flit_valid),
        .rx_flit_data_o       (rx_flit_data),
        .rx_flit_cntl_o       (rx_flit_cntl),
        .rx_flit_chunk_perr_o (rx_flit_chunk_perr),
        .rx_flit_cntl_perr_o  (rx_flit_cntl_perr),
        .rx_slot_free_i       (rx_slot_free),
        .cxs_tx_valid_o       (cxs_tx_valid_o[p]),
        .cxs_tx_validchk_o    (cxs_tx_validchk_o[p]),
        .cxs_tx_data_o        (cxs_tx_data_o[p]),
        .cxs_tx_datachk_o     (cxs_tx_datachk_o[p]),
        .cxs_tx_cntl_o        (cxs_tx_cntl_o[p]),
        .cxs_tx_cntlchk_o     (cxs_tx_cntlchk_o[p]),
        .cxs_tx_crdgnt_i      (cxs_tx_crdgnt_i[p]),
        .cxs_tx_crdgntchk_i   (cxs_tx_crdgntchk_i[p]),
        .cxs_tx_crdrtn_o      (cxs_tx_crdrtn_o[p]),
        .cxs_tx_crdrtnchk_o   (cxs_tx_crdrtnchk_o[p]),
        .cxs_tx_activereq_o   (cxs_tx_activereq_o[p]),
        .cxs_tx_activereqchk_o(cxs_tx_activereqchk_o[p]),
        .cxs_tx_activeack_i   (cxs_tx_activeack_i[p]),
        .cxs_tx_activeackchk_i(cxs_tx_activeackchk_i[p]),
        .cxs_tx_deacthint_i   (cxs_tx_deacthint_i[p]),
        .cxs_rx_valid_i       (cxs_rx_valid_i[p]),
        .cxs_rx_validchk_i    (cxs_rx_validchk_i[p]),
        .cxs_rx_data_i        (cxs_rx_data_i[p]),
        .cxs_rx_datachk_i     (cxs_rx_datachk_i[p]),
        .cxs_rx_cntl_i        (cxs_rx_cntl_i[p]),
        .cxs_rx_cntlchk_i     (cxs_rx_cntlchk_i[p]),
        .cxs_rx_crdgnt_o      (cxs_rx_crdgnt_o[p]),
        .cxs_rx_crdgntchk_o   (cxs_rx_crdgntchk_o[p]),
        .cxs_rx_crdrtn_i      (cxs_rx_crdrtn_i[p]),
        .cxs_rx_crdrtnchk_i   (cxs_rx_crdrtnchk_i[p]),
        .cxs_rx_activereq_i   (cxs_rx_activereq_i[p]),
        .cxs_rx_activereqchk_i(cxs_rx_activereqchk_i[p]),
        .cxs_rx_activeack_o   (cxs_rx_activeack_o[p]),
        .cxs_rx_activeackchk_o(cxs_rx_activeackchk_o[p]),
        .cxs_rx_deacthint_o   (cxs_rx_deacthint_o[p])
    );

    // ---------------------------------------------------------------------------
    // Flit packer
    // ---------------------------------------------------------------------------

    // The packer registers LINK_UP as well, so class credits follow it a cycle
    // late. Class traffic waits for it and software clears it only on a
    // quiesced link, so the extra cycle does not change what the port sends.
    tsy_flit_packer u_packer (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .socket_id_i      (socket_id_i),
        .peer_id_i        (socket_id_i ^ SOCKET_W'(1 << p)),
        .link_en_next_i   (present),
        .lc_up_req_i      (lc_up_req),
        .link_up_next_i   (link_up_i[p]),
        .crd_idle_i       (crd_idle_q),
        .req_starve_i     (req_starve_i),
        .pkt_valid_i      (tx_valid[p]),
        .pkt_ready_o      (tx_ready[p]),
        .pkt_i            (tx_pkt[p]),
        .rtn_owed_i       (rtn_owed),
        .rtn_taken_o      (rtn_taken),
        .peer_crd_valid_i (peer_crd_valid),
        .peer_crd_i       (peer_crd),
        .peer_init_valid_i(peer_init_valid),
        .peer_init_i      (peer_init),
        .tx_flit_valid_o  (tx_flit_valid),
        .tx_flit_ready_i  (tx_flit_ready),
        .tx_flit_data_o   (tx_flit_data),
        .tx_flit_cntl_o   (tx_flit_cntl),
        .tx_packet_open_o (tx_packet_open),
        .idle_o           (packer_idle[p]),
        .stat_flit_o      (stat_flit_o[p]),
        .stat_bytes_o     (stat_bytes_o[p]),
        .stat_crd_stall_o (stat_crd_stall_o[p])
    );

    // ---------------------------------------------------------------------------
    // Receive buffer
    // ---------------------------------------------------------------------------

    tsy_rx_buffer u_rx_buffer (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .link_en_i           (present),
        .rx_flit_valid_i     (rx_flit_valid),
        .rx_flit_data_i      (rx_flit_data),
        .rx_flit_cntl_i      (rx_flit_cntl),
        .rx_flit_chunk_perr_i(rx_flit_chunk_perr),
        .rx_flit_cntl_perr_i (rx_flit_cntl_perr),
        .rx_slot_free_o      (rx_slot_free),
        .pkt_valid_o         (rx_valid[p]),
        .pkt_o               (rx_pkt[p]),
        .pkt_pop_i           (rx_pop[p]),
        .rtn_owed_o          (rtn_owed),
        .rtn_taken_i         (rtn_taken),
        .peer_crd_valid_o    (peer_crd_valid),
        .peer_crd_o          (peer_crd),
        .peer_init_valid_o   (peer_init_valid),
        .peer_init_o         (peer_init),
        .peer_up_o           (peer_up),
        .err_o               (rxb_err),
        .link_down_req_o     (link_down_req),
        .rx_empty_o          (rx_empty_o[p])
    );

    // ---------------------------------------------------------------------------
    // Checks
    // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
    // The simulator can evaluate a |=> antecedent on signals local to this
    // block with another port's copy, so the previous cycle is registered here.
    logic disabled_q;
    logic fault_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        disabled_q   <= 1'b0;
        fault_seen_q <= 1'b0;
      end else begin
        disabled_q   <= !link_en;
        fault_seen_q <= link_down_req && link_en_i[p];
      end
    end

    `TSY_ASSERT(a_ack_needs_enable, !link_ack_o[p] || link_en, clk_i, rst_ni)
    `TSY_ASSERT(a_ack_clears_down, link_ack_o[p] |=> !link_down_o[p] || !link_ack_o[p], clk_i,
                rst_ni)
    `TSY_ASSERT(a_down_when_disabled, disabled_q |-> link_down_o[p], clk_i, rst_ni)
    `TSY_ASSERT(a_fault_takes_down, fault_seen_q |-> !link_en, clk_i, rst_ni)
    `TSY_ASSERT(a_deactivate_between_packets, tx_packet_open |-> tx_state_o[p] != CXS_DEACTIVATE,
                clk_i, rst_ni)

    // Each kind but code 0x01 comes from one side alone, so nothing is lost by the merge
    `TSY_ASSERT(a_port_err_kinds,
                {cxs_err.ecc_line_uncorrected, cxs_err.ecc_uncorrected, cxs_err.ecc_corrected,
                 cxs_err.end_error, cxs_err.hdr_parity, cxs_err.data_parity} == '0,
                clk_i, rst_ni)
    `TSY_ASSERT(a_rxb_err_kinds,
                {rxb_err.ctrl_parity, rxb_err.out_of_sequence, rxb_err.deact_timeout} == '0, clk_i,
                rst_ni)
`endif
  end

endmodule
