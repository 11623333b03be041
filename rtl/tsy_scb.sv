// =============================================================================
// tsy_scb.sv : socket coherence bridge, one address plane
// =============================================================================

`include "tsy_assert.svh"

module tsy_scb
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_ctrl_pkg::*;
  import tsy_coh_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES,
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    // Straps and interrupt
    input  logic [SOCKET_W-1:0] socket_id_i,
    input  logic [ PLANE_W-1:0] plane_id_i,
    output logic                irq_o,

    // Mesh receive channels
    input  logic      mesh_rx_req_valid_i,
    input  tsy_mreq_t mesh_rx_req_flit_i,
    output logic      mesh_rx_req_crd_o,
    input  logic      mesh_rx_rsp_valid_i,
    input  tsy_mrsp_t mesh_rx_rsp_flit_i,
    output logic      mesh_rx_rsp_crd_o,
    input  logic      mesh_rx_snp_valid_i,
    input  tsy_msnp_t mesh_rx_snp_flit_i,
    output logic      mesh_rx_snp_crd_o,
    input  logic      mesh_rx_dat_valid_i,
    input  tsy_mdat_t mesh_rx_dat_flit_i,
    output logic      mesh_rx_dat_crd_o,

    // Mesh transmit channels
    output logic      mesh_tx_req_valid_o,
    output tsy_mreq_t mesh_tx_req_flit_o,
    input  logic      mesh_tx_req_crd_i,
    output logic      mesh_tx_rsp_valid_o,
    output tsy_mrsp_t mesh_tx_rsp_flit_o,
    input  logic      mesh_tx_rsp_crd_i,
    output logic      mesh_tx_snp_valid_o,
    output tsy_msnp_t mesh_tx_snp_flit_o,
    input  logic      mesh_tx_snp_crd_i,
    output logic      mesh_tx_dat_valid_o,
    output tsy_mdat_t mesh_tx_dat_flit_o,
    input  logic      mesh_tx_dat_crd_i,

    // CXS ports, one element per link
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

    // APB completer
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned TC_PORTS = TC_NUM_REQ;
  localparam int unsigned HF_PORTS = HF_NUM_REQ;
  localparam int unsigned TRK_TC_PORTS = 2;
  localparam int unsigned RQE_TC_PORTS = 2;
  localparam int unsigned RQE_HF_PORTS = 1;
  localparam int unsigned RQE_SOURCES = NUM_LANES * LANE_SINKS;

  // Engine side port order: entries, forwarding
  localparam int unsigned RQE_TC_ENGINE = 0;
  localparam int unsigned RQE_TC_FORWARD = 1;
  localparam int unsigned RQE_HF_ENGINE = 0;

  localparam int unsigned WB_SOURCES = 2;
  localparam int unsigned WB_FROM_TRACKER = 0;
  localparam int unsigned WB_FROM_ARRIVAL = 1;

  // Injection ports by class and delivery ports by credit queue
  localparam int unsigned INJ_REQ = int'(CLS_REQ);
  localparam int unsigned INJ_PER = int'(CLS_PER);
  localparam int unsigned INJ_RSP = int'(CLS_RSP);
  localparam int unsigned INJ_WB = int'(CLS_WB);
  localparam int unsigned DLV_PER = int'(CQ_PER);
  localparam int unsigned DLV_RSP = int'(CQ_RSP);
  localparam int unsigned DLV_WB = int'(CQ_WB);

  // ===========================================================================
  // Control unit outputs
  // ===========================================================================

  logic               [      NUM_PORTS-1:0]                  link_en;
  logic               [      NUM_PORTS-1:0]                  link_req;
  logic               [      NUM_PORTS-1:0]                  link_up;
  logic               [      NUM_PORTS-1:0]                  link_deact_hint;
  logic               [DEACT_TIMEOUT_W-1:0]                  deact_timeout;
  logic               [     CFG_BYTE_W-1:0]                  crd_idle;
  logic               [     CFG_BYTE_W-1:0]                  req_starve;
  logic               [      TIMEOUT_W-1:0]                  req_timeout;
  logic               [    WAY_LIMIT_W-1:0]                  tc_way_limit;
  logic               [      NODE_ID_W-1:0]                  home_node;
  logic               [      NODE_ID_W-1:0]                  bridge_node;
  logic               [     HOME_LSB_W-1:0]                  home_lsb;
  logic                                                      join_ack;
  logic                                                      quiesce_req;

  // ===========================================================================
  // Link agent status and local ports
  // ===========================================================================

  logic               [      NUM_PORTS-1:0]                  link_ack;
  logic               [      NUM_PORTS-1:0]                  link_down;
  logic               [      NUM_PORTS-1:0]                  rx_empty;
  logic               [      NUM_PORTS-1:0]                  peer_deact_hint;
  tsy_cxs_state_e     [      NUM_PORTS-1:0]                  tx_state;
  tsy_cxs_state_e     [      NUM_PORTS-1:0]                  rx_state;
  tsy_link_err_t      [      NUM_PORTS-1:0]                  link_err;
  logic               [      NUM_PORTS-1:0]                  stat_flit;
  logic               [      NUM_PORTS-1:0][            6:0] stat_bytes;
  logic               [      NUM_PORTS-1:0]                  stat_crd_stall;
  logic                                                      staged_idle;

  logic               [        NUM_CLS-1:0]                  inj_valid;
  logic               [        NUM_CLS-1:0]                  inj_ready;
  tsy_pkt_t           [        NUM_CLS-1:0]                  inj_pkt;
  logic               [         NUM_CQ-1:0]                  dlv_valid;
  logic               [         NUM_CQ-1:0]                  dlv_ready;
  tsy_pkt_t           [         NUM_CQ-1:0]                  dlv_pkt;

  // ===========================================================================
  // Tag array ports
  // ===========================================================================

  logic               [       TC_PORTS-1:0]                  tc_req_valid;
  logic               [       TC_PORTS-1:0]                  tc_req_ready;
  tsy_tc_req_t        [       TC_PORTS-1:0]                  tc_req;
  logic               [       TC_PORTS-1:0]                  tc_rsp_valid;
  logic               [       TC_PORTS-1:0]                  tc_rsp_ready;
  tsy_tc_rsp_t        [       TC_PORTS-1:0]                  tc_rsp;
  tsy_tag_err_t                                              tc_err;
  logic                                                      tc_ready;

  logic               [       HF_PORTS-1:0]                  hf_req_valid;
  logic               [       HF_PORTS-1:0]                  hf_req_ready;
  tsy_hf_req_t        [       HF_PORTS-1:0]                  hf_req;
  logic               [       HF_PORTS-1:0]                  hf_rsp_valid;
  logic               [       HF_PORTS-1:0]                  hf_rsp_ready;
  tsy_hf_rsp_t        [       HF_PORTS-1:0]                  hf_rsp;
  tsy_tag_err_t                                              hf_err;
  logic                                                      hf_ready;
  tsy_tag_freed_t     [       HF_BANKS-1:0]                  hf_freed;

  logic               [       TC_BANKS-1:0]                  tc_ik_req_valid;
  logic               [       TC_BANKS-1:0]                  tc_ik_req_ready;
  tsy_tc_req_t        [       TC_BANKS-1:0]                  tc_ik_req;
  logic               [       TC_BANKS-1:0]                  tc_ik_rsp_valid;
  logic               [       TC_BANKS-1:0]                  tc_ik_rsp_ready;
  tsy_tc_rsp_t        [       TC_BANKS-1:0]                  tc_ik_rsp;
  logic               [       HF_BANKS-1:0]                  hf_ik_req_valid;
  logic               [       HF_BANKS-1:0]                  hf_ik_req_ready;
  tsy_hf_req_t        [       HF_BANKS-1:0]                  hf_ik_req;
  logic               [       HF_BANKS-1:0]                  hf_ik_rsp_valid;
  logic               [       HF_BANKS-1:0]                  hf_ik_rsp_ready;
  tsy_hf_rsp_t        [       HF_BANKS-1:0]                  hf_ik_rsp;

  // Tracker side
  logic               [   TRK_TC_PORTS-1:0]                  trk_tc_req_valid;
  logic               [   TRK_TC_PORTS-1:0]                  trk_tc_req_ready;
  tsy_tc_req_t        [   TRK_TC_PORTS-1:0]                  trk_tc_req;
  logic               [   TRK_TC_PORTS-1:0]                  trk_tc_rsp_valid;
  logic               [   TRK_TC_PORTS-1:0]                  trk_tc_rsp_ready;
  tsy_tc_rsp_t        [   TRK_TC_PORTS-1:0]                  trk_tc_rsp;

  // Engine side
  logic               [   RQE_TC_PORTS-1:0]                  rqe_tc_req_valid;
  logic               [   RQE_TC_PORTS-1:0]                  rqe_tc_req_ready;
  tsy_tc_req_t        [   RQE_TC_PORTS-1:0]                  rqe_tc_req;
  logic               [   RQE_TC_PORTS-1:0]                  rqe_tc_rsp_valid;
  logic               [   RQE_TC_PORTS-1:0]                  rqe_tc_rsp_ready;
  tsy_tc_rsp_t        [   RQE_TC_PORTS-1:0]                  rqe_tc_rsp;
  logic               [   RQE_HF_PORTS-1:0]                  rqe_hf_req_valid;
  logic               [   RQE_HF_PORTS-1:0]                  rqe_hf_req_ready;
  tsy_hf_req_t        [   RQE_HF_PORTS-1:0]                  rqe_hf_req;
  logic               [   RQE_HF_PORTS-1:0]                  rqe_hf_rsp_valid;
  logic               [   RQE_HF_PORTS-1:0]                  rqe_hf_rsp_ready;
  tsy_hf_rsp_t        [   RQE_HF_PORTS-1:0]                  rqe_hf_rsp;

  // ===========================================================================
  // Mesh interface streams
  // ===========================================================================

  logic                                                      tracker_req_valid;
  logic                                                      tracker_req_ready;
  tsy_mesh_creq_t                                            tracker_req;
  logic                                                      tracker_home_snoop_valid;
  logic                                                      tracker_home_snoop_ready;
  tsy_mesh_hsnp_t                                            tracker_home_snoop;
  logic                                                      tracker_ack_valid;
  logic                                                      tracker_ack_ready;
  tsy_mesh_cack_t                                            tracker_ack;
  logic                                                      tracker_write_data_valid;
  logic                                                      tracker_write_data_ready;
  tsy_mesh_cwdat_t                                           tracker_write_data;
  logic                                                      tracker_rsp_valid;
  logic                                                      tracker_rsp_ready;
  tsy_mesh_crsp_t                                            tracker_rsp;
  logic                                                      tracker_home_rsp_valid;
  logic                                                      tracker_home_rsp_ready;
  tsy_mesh_hrsp_t                                            tracker_home_rsp;
  logic                                                      tracker_data_valid;
  logic                                                      tracker_data_ready;
  tsy_mesh_cdat_t                                            tracker_data;
  logic                                                      tracker_home_data_valid;
  logic                                                      tracker_home_data_ready;
  tsy_mesh_hdat_t                                            tracker_home_data;
  logic                                                      tracker_snoop_valid;
  logic                                                      tracker_snoop_ready;
  tsy_mesh_snp_req_t                                         tracker_snoop;
  logic                                                      tracker_snoop_done_valid;
  logic                                                      tracker_snoop_done_ready;
  tsy_mesh_snp_done_t                                        tracker_snoop_done;

  logic                                                      engine_req_valid;
  logic                                                      engine_req_ready;
  tsy_mesh_ereq_t                                            engine_req;
  logic                                                      engine_read_data_valid;
  logic                                                      engine_read_data_ready;
  tsy_mesh_erdat_t                                           engine_read_data;
  logic                                                      engine_write_ack_valid;
  logic                                                      engine_write_ack_ready;
  logic               [      RQE_IDX_W-1:0]                  engine_write_ack;
  logic                                                      engine_ack_valid;
  logic                                                      engine_ack_ready;
  logic               [      RQE_IDX_W-1:0]                  engine_ack;
  logic                                                      engine_write_data_valid;
  logic                                                      engine_write_data_ready;
  tsy_mesh_ewdat_t                                           engine_write_data;
  logic                                                      engine_snoop_valid;
  logic                                                      engine_snoop_ready;
  tsy_mesh_snp_req_t                                         engine_snoop;
  logic                                                      engine_snoop_done_valid;
  logic                                                      engine_snoop_done_ready;
  tsy_mesh_snp_done_t                                        engine_snoop_done;

  logic                                                      filter_req_valid;
  logic                                                      filter_req_ready;
  tsy_mesh_freq_t                                            filter_req;
  logic                                                      filter_write_data_valid;
  logic                                                      filter_write_data_ready;
  tsy_mesh_fwdat_t                                           filter_write_data;
  logic                                                      filter_write_ack_valid;
  logic                                                      filter_write_ack_ready;
  logic               [  FILTER_WBUF_W-1:0]                  filter_write_ack;

  tsy_mesh_err_t                                             mesh_err;
  logic                                                      mesh_idle;

  // ===========================================================================
  // Between the coherence units
  // ===========================================================================

  // Tracker and token arrival
  logic                                                      tokens_valid;
  logic                                                      tokens_ready;
  tsy_trk_tokens_t                                           tokens;
  logic                                                      home_write_valid;
  logic                                                      home_write_ready;
  tsy_home_write_t                                           home_write;
  logic                                                      home_write_done_valid;
  logic               [      TRK_IDX_W-1:0]                  home_write_done_entry;

  // Tracker and engine
  logic                                                      cancel_valid;
  logic                                                      cancel_ready;
  tsy_rqe_cancel_t                                           cancel;
  logic               [                1:0]                  tracker_done_valid;
  logic               [                1:0][  TRK_IDX_W-1:0] tracker_done_entry;
  logic                                                      engine_done_valid;
  logic               [      RQE_IDX_W-1:0]                  engine_done_entry;

  // Persistent table
  logic                                                      miss_valid;
  logic                                                      miss_ready;
  logic                                                      miss_deactivate;
  logic               [        PSLOT_W-1:0]                  miss_slot;
  logic                                                      miss_write;
  logic               [    LINE_ADDR_W-1:0]                  miss_addr;
  logic                                                      query_valid;
  logic               [    LINE_ADDR_W-1:0]                  query_addr;
  logic                                                      query_result_valid;
  logic                                                      query_marked;
  logic               [     PT_LOOKUPS-1:0]                  lookup_valid;
  logic               [     PT_LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr;
  logic               [     PT_LOOKUPS-1:0]                  lookup_result_valid;
  logic               [     PT_LOOKUPS-1:0]                  lookup_active;
  logic               [     PT_LOOKUPS-1:0][   SOCKET_W-1:0] lookup_socket;
  logic               [     PT_LOOKUPS-1:0][    PSLOT_W-1:0] lookup_slot;
  logic               [     PT_LOOKUPS-1:0]                  lookup_write;
  logic                                                      table_action_valid;
  logic                                                      table_action_ready;
  tsy_ptable_action_t                                        table_action;
  logic                                                      arrival_kick_valid;
  logic                                                      arrival_kick_ready;
  tsy_ptable_action_t                                        arrival_kick;
  logic                                                      tracker_kick_valid;
  logic                                                      tracker_kick_ready;
  tsy_ptable_action_t                                        tracker_kick;
  logic                                                      kick_valid;
  logic                                                      kick_ready;
  tsy_ptable_action_t                                        kick;
  logic                                                      ptable_idle;
  logic                                                      yield_valid;
  logic                                                      yield_ready;
  tsy_trk_yield_t                                            yield;
  logic                                                      recall_valid;
  logic                                                      recall_ready;
  logic                                                      recall_deactivate;
  logic               [    LINE_ADDR_W-1:0]                  recall_addr;
  logic                                                      tracker_recall;

  // Response injection sources: engine and tracker
  logic               [                1:0]                  rsp_src_valid;
  logic               [                1:0]                  rsp_src_ready;
  tsy_pkt_t           [                1:0]                  rsp_src_pkt;

  // Writeback injection sources
  logic               [     WB_SOURCES-1:0]                  wb_valid;
  logic               [     WB_SOURCES-1:0]                  wb_ready;
  tsy_pkt_t           [     WB_SOURCES-1:0]                  wb_pkt;

  // Counters, errors and quiesce
  logic                                                      tracker_retry;
  logic                                                      tracker_escalation;
  logic                                                      tracker_idle;
  logic                                                      engine_idle;
  logic                                                      arrival_idle;
  tsy_coh_err_t                                              arrival_err;
  tsy_coh_err_t       [COH_ERR_SOURCES-1:0]                  coh_err;

  // ===========================================================================
  // Control unit
  // ===========================================================================

  tsy_ctrl #(
      .TC_LINES_INST(TC_LINES_INST),
      .HF_LINES_INST(HF_LINES_INST)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .socket_id_i      (socket_id_i),
      .plane_id_i       (plane_id_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq_o),
      .link_en_o        (link_en),
      .link_req_o       (link_req),
      .link_up_o        (link_up),
      .link_deact_hint_o(link_deact_hint),
      .deact_timeout_o  (deact_timeout),
      .crd_idle_o       (crd_idle),
      .req_starve_o     (req_starve),
      .link_ack_i       (link_ack),
      .link_down_i      (link_down),
      .tx_state_i       (tx_state),
      .rx_state_i       (rx_state),
      .peer_deact_hint_i(peer_deact_hint),
      .rx_empty_i       (rx_empty),
      .link_err_i       (link_err),
      .coh_err_i        (coh_err),
      .stat_flit_i      (stat_flit),
      .stat_bytes_i     (stat_bytes),
      .stat_crd_stall_i (stat_crd_stall),
      .retry_i          (tracker_retry),
      .escalation_i     (tracker_escalation),
      .recall_i         (tracker_recall),
      .tracker_idle_i   (tracker_idle),
      .engine_idle_i    (engine_idle && arrival_idle),
      .persist_idle_i   (ptable_idle),
      .staged_idle_i    (staged_idle),
      .mesh_idle_i      (mesh_idle),
      .req_timeout_o    (req_timeout),
      .tc_way_limit_o   (tc_way_limit),
      .home_node_o      (home_node),
      .bridge_node_o    (bridge_node),
      .home_lsb_o       (home_lsb),
      .join_ack_o       (join_ack),
      .quiesce_req_o    (quiesce_req)
  );

  // ---------------------------------------------------------------------------
  // Error sources
  // ---------------------------------------------------------------------------

  // Token arrival reports on the tracker's source
  always_comb begin
    coh_err                        = '0;
    coh_err[COH_ERR_TRACKER]       = arrival_err;
    coh_err[COH_ERR_TCACHE]        = tsy_coh_err_t'(tc_err);
    coh_err[COH_ERR_HFILTER]       = tsy_coh_err_t'(hf_err);
    coh_err[COH_ERR_MESH].valid    = mesh_err.valid;
    coh_err[COH_ERR_MESH].code     = ERR_CODE_W'(mesh_err.code);
    coh_err[COH_ERR_MESH].addr     = mesh_err.addr;
  end

  // The control unit records no node for mesh errors
  logic unused_mesh_err_node;
  assign unused_mesh_err_node = ^mesh_err.node;

  // ===========================================================================
  // Link agent
  // ===========================================================================

  logic     [NUM_LANES-1:0] dlv_req2_valid;
  logic     [NUM_LANES-1:0] dlv_req2_ready;
  tsy_pkt_t [NUM_LANES-1:0] dlv_req2_pkt;

  tsy_link_agent #(
      .REQ_SINKS(LANE_SINKS)
  ) u_link_agent (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .link_en_i            (link_en),
      .link_req_i           (link_req),
      .link_up_i            (link_up),
      .link_deact_hint_i    (link_deact_hint),
      .deact_timeout_i      (deact_timeout),
      .crd_idle_i           (crd_idle),
      .req_starve_i         (req_starve),
      .link_ack_o           (link_ack),
      .link_down_o          (link_down),
      .rx_empty_o           (rx_empty),
      .peer_deact_hint_o    (peer_deact_hint),
      .tx_state_o           (tx_state),
      .rx_state_o           (rx_state),
      .err_o                (link_err),
      .stat_flit_o          (stat_flit),
      .stat_bytes_o         (stat_bytes),
      .stat_crd_stall_o     (stat_crd_stall),
      .inj_valid_i          (inj_valid),
      .inj_ready_o          (inj_ready),
      .inj_pkt_i            (inj_pkt),
      .dlv_valid_o          (dlv_valid),
      .dlv_ready_i          (dlv_ready),
      .dlv_pkt_o            (dlv_pkt),
      .dlv_req2_valid_o     (dlv_req2_valid),
      .dlv_req2_ready_i     (dlv_req2_ready),
      .dlv_req2_pkt_o       (dlv_req2_pkt),
      .staged_idle_o        (staged_idle),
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

  // ---------------------------------------------------------------------------
  // Writeback merge
  // ---------------------------------------------------------------------------

  tsy_scb_merge #(
      .NUM_SRC(2)
  ) u_rsp_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (rsp_src_valid),
      .src_ready_o   (rsp_src_ready),
      .src_pkt_i     (rsp_src_pkt),
      .merged_valid_o(inj_valid[INJ_RSP]),
      .merged_ready_i(inj_ready[INJ_RSP]),
      .merged_pkt_o  (inj_pkt[INJ_RSP])
  );

  tsy_scb_merge #(
      .NUM_SRC(WB_SOURCES)
  ) u_wb_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (wb_valid),
      .src_ready_o   (wb_ready),
      .src_pkt_i     (wb_pkt),
      .merged_valid_o(inj_valid[INJ_WB]),
      .merged_ready_i(inj_ready[INJ_WB]),
      .merged_pkt_o  (inj_pkt[INJ_WB])
  );

  // ===========================================================================
  // Mesh interface
  // ===========================================================================

  tsy_mesh_if u_mesh_if (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .socket_id_i               (socket_id_i),
      .plane_id_i                (plane_id_i),
      .home_node_i               (home_node),
      .bridge_node_i             (bridge_node),
      .home_lsb_i                (home_lsb),
      .join_ack_i                (join_ack),
      .quiesce_req_i             (quiesce_req),
      .mesh_rx_req_valid_i       (mesh_rx_req_valid_i),
      .mesh_rx_req_flit_i        (mesh_rx_req_flit_i),
      .mesh_rx_req_crd_o         (mesh_rx_req_crd_o),
      .mesh_rx_rsp_valid_i       (mesh_rx_rsp_valid_i),
      .mesh_rx_rsp_flit_i        (mesh_rx_rsp_flit_i),
      .mesh_rx_rsp_crd_o         (mesh_rx_rsp_crd_o),
      .mesh_rx_snp_valid_i       (mesh_rx_snp_valid_i),
      .mesh_rx_snp_flit_i        (mesh_rx_snp_flit_i),
      .mesh_rx_snp_crd_o         (mesh_rx_snp_crd_o),
      .mesh_rx_dat_valid_i       (mesh_rx_dat_valid_i),
      .mesh_rx_dat_flit_i        (mesh_rx_dat_flit_i),
      .mesh_rx_dat_crd_o         (mesh_rx_dat_crd_o),
      .mesh_tx_req_valid_o       (mesh_tx_req_valid_o),
      .mesh_tx_req_flit_o        (mesh_tx_req_flit_o),
      .mesh_tx_req_crd_i         (mesh_tx_req_crd_i),
      .mesh_tx_rsp_valid_o       (mesh_tx_rsp_valid_o),
      .mesh_tx_rsp_flit_o        (mesh_tx_rsp_flit_o),
      .mesh_tx_rsp_crd_i         (mesh_tx_rsp_crd_i),
      .mesh_tx_snp_valid_o       (mesh_tx_snp_valid_o),
      .mesh_tx_snp_flit_o        (mesh_tx_snp_flit_o),
      .mesh_tx_snp_crd_i         (mesh_tx_snp_crd_i),
      .mesh_tx_dat_valid_o       (mesh_tx_dat_valid_o),
      .mesh_tx_dat_flit_o        (mesh_tx_dat_flit_o),
      .mesh_tx_dat_crd_i         (mesh_tx_dat_crd_i),
      .tracker_req_valid_o       (tracker_req_valid),
      .tracker_req_ready_i       (tracker_req_ready),
      .tracker_req_o             (tracker_req),
      .tracker_home_snoop_valid_o(tracker_home_snoop_valid),
      .tracker_home_snoop_ready_i(tracker_home_snoop_ready),
      .tracker_home_snoop_o      (tracker_home_snoop),
      .tracker_ack_valid_o       (tracker_ack_valid),
      .tracker_ack_ready_i       (tracker_ack_ready),
      .tracker_ack_o             (tracker_ack),
      .tracker_write_data_valid_o(tracker_write_data_valid),
      .tracker_write_data_ready_i(tracker_write_data_ready),
      .tracker_write_data_o      (tracker_write_data),
      .engine_read_data_valid_o  (engine_read_data_valid),
      .engine_read_data_ready_i  (engine_read_data_ready),
      .engine_read_data_o        (engine_read_data),
      .engine_write_ack_valid_o  (engine_write_ack_valid),
      .engine_write_ack_ready_i  (engine_write_ack_ready),
      .engine_write_ack_o        (engine_write_ack),
      .filter_write_ack_valid_o  (filter_write_ack_valid),
      .filter_write_ack_ready_i  (filter_write_ack_ready),
      .filter_write_ack_o        (filter_write_ack),
      .engine_req_valid_i        (engine_req_valid),
      .engine_req_ready_o        (engine_req_ready),
      .engine_req_i              (engine_req),
      .filter_req_valid_i        (filter_req_valid),
      .filter_req_ready_o        (filter_req_ready),
      .filter_req_i              (filter_req),
      .tracker_rsp_valid_i       (tracker_rsp_valid),
      .tracker_rsp_ready_o       (tracker_rsp_ready),
      .tracker_rsp_i             (tracker_rsp),
      .tracker_home_rsp_valid_i  (tracker_home_rsp_valid),
      .tracker_home_rsp_ready_o  (tracker_home_rsp_ready),
      .tracker_home_rsp_i        (tracker_home_rsp),
      .engine_ack_valid_i        (engine_ack_valid),
      .engine_ack_ready_o        (engine_ack_ready),
      .engine_ack_i              (engine_ack),
      .tracker_data_valid_i      (tracker_data_valid),
      .tracker_data_ready_o      (tracker_data_ready),
      .tracker_data_i            (tracker_data),
      .tracker_home_data_valid_i (tracker_home_data_valid),
      .tracker_home_data_ready_o (tracker_home_data_ready),
      .tracker_home_data_i       (tracker_home_data),
      .engine_write_data_valid_i (engine_write_data_valid),
      .engine_write_data_ready_o (engine_write_data_ready),
      .engine_write_data_i       (engine_write_data),
      .filter_write_data_valid_i (filter_write_data_valid),
      .filter_write_data_ready_o (filter_write_data_ready),
      .filter_write_data_i       (filter_write_data),
      .tracker_snoop_valid_i     (tracker_snoop_valid),
      .tracker_snoop_ready_o     (tracker_snoop_ready),
      .tracker_snoop_i           (tracker_snoop),
      .engine_snoop_valid_i      (engine_snoop_valid),
      .engine_snoop_ready_o      (engine_snoop_ready),
      .engine_snoop_i            (engine_snoop),
      .tracker_snoop_done_valid_o(tracker_snoop_done_valid),
      .tracker_snoop_done_ready_i(tracker_snoop_done_ready),
      .tracker_snoop_done_o      (tracker_snoop_done),
      .engine_snoop_done_valid_o (engine_snoop_done_valid),
      .engine_snoop_done_ready_i (engine_snoop_done_ready),
      .engine_snoop_done_o       (engine_snoop_done),
      .err_o                     (mesh_err),
      .idle_o                    (mesh_idle)
  );

  // ===========================================================================
  // Token cache and home filter
  // ===========================================================================

  logic                             tc_post_valid;
  logic           [LINE_ADDR_W-1:0] tc_post_addr;
  tsy_tag_freed_t [   TC_BANKS-1:0] tc_freed;

  tsy_tcache #(
      .LINES(TC_LINES_INST)
  ) u_tcache (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_o          (tc_ready),
      .way_limit_i      (TC_WAY_LIMIT_W'(tc_way_limit)),
      .req_valid_i      (tc_req_valid),
      .req_ready_o      (tc_req_ready),
      .req_i            (tc_req),
      .rsp_valid_o      (tc_rsp_valid),
      .rsp_ready_i      (tc_rsp_ready),
      .rsp_o            (tc_rsp),
      .tc_ik_req_valid_i(tc_ik_req_valid),
      .tc_ik_req_ready_o(tc_ik_req_ready),
      .tc_ik_req_i      (tc_ik_req),
      .tc_ik_rsp_valid_o(tc_ik_rsp_valid),
      .tc_ik_rsp_ready_i(tc_ik_rsp_ready),
      .tc_ik_rsp_o      (tc_ik_rsp),
      .post_valid_o     (tc_post_valid),
      .post_addr_o      (tc_post_addr),
      .freed_o          (tc_freed),
      .err_o            (tc_err)
  );

  tsy_hfilter #(
      .LINES(HF_LINES_INST)
  ) u_hfilter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_o          (hf_ready),
      .req_valid_i      (hf_req_valid),
      .req_ready_o      (hf_req_ready),
      .req_i            (hf_req),
      .rsp_valid_o      (hf_rsp_valid),
      .rsp_ready_i      (hf_rsp_ready),
      .rsp_o            (hf_rsp),
      .hf_ik_req_valid_i(hf_ik_req_valid),
      .hf_ik_req_ready_o(hf_ik_req_ready),
      .hf_ik_req_i      (hf_ik_req),
      .hf_ik_rsp_valid_o(hf_ik_rsp_valid),
      .hf_ik_rsp_ready_i(hf_ik_rsp_ready),
      .hf_ik_rsp_o      (hf_ik_rsp),
      .err_o            (hf_err),
      .freed_o          (hf_freed)
  );

  // Requests offered while the arrays clear simply wait on their ready
  logic unused_array_ready;
  assign unused_array_ready = tc_ready ^ hf_ready;

  // ---------------------------------------------------------------------------
  // Token cache port owners
  // ---------------------------------------------------------------------------

  // Former per-lane intake ports are unused
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_tc_intake
    localparam int unsigned PORT = TC_PORT_INTAKE0 + lane;

    assign tc_req_valid[PORT] = 1'b0;
    assign tc_req[PORT]       = '0;
    assign tc_rsp_ready[PORT] = 1'b1;
  end

  assign tc_req_valid[TC_PORT_ENGINE]              = rqe_tc_req_valid[RQE_TC_ENGINE];
  assign tc_req[TC_PORT_ENGINE]                    = rqe_tc_req[RQE_TC_ENGINE];
  assign rqe_tc_req_ready[RQE_TC_ENGINE]           = tc_req_ready[TC_PORT_ENGINE];
  assign rqe_tc_rsp_valid[RQE_TC_ENGINE]           = tc_rsp_valid[TC_PORT_ENGINE];
  assign rqe_tc_rsp[RQE_TC_ENGINE]                 = tc_rsp[TC_PORT_ENGINE];
  assign tc_rsp_ready[TC_PORT_ENGINE]              = rqe_tc_rsp_ready[RQE_TC_ENGINE];

  assign tc_req_valid[TC_PORT_FORWARD]             = rqe_tc_req_valid[RQE_TC_FORWARD];
  assign tc_req[TC_PORT_FORWARD]                   = rqe_tc_req[RQE_TC_FORWARD];
  assign rqe_tc_req_ready[RQE_TC_FORWARD]          = tc_req_ready[TC_PORT_FORWARD];
  assign rqe_tc_rsp_valid[RQE_TC_FORWARD]          = tc_rsp_valid[TC_PORT_FORWARD];
  assign rqe_tc_rsp[RQE_TC_FORWARD]                = tc_rsp[TC_PORT_FORWARD];
  assign tc_rsp_ready[TC_PORT_FORWARD]             = rqe_tc_rsp_ready[RQE_TC_FORWARD];

  // Tracker owns the local-miss and copies ports, in that order
  assign tc_req_valid[TC_PORT_COPIES:TC_PORT_MISS] = trk_tc_req_valid;
  assign tc_req[TC_PORT_COPIES:TC_PORT_MISS]       = trk_tc_req;
  assign trk_tc_req_ready                          = tc_req_ready[TC_PORT_COPIES:TC_PORT_MISS];
  assign trk_tc_rsp_valid                          = tc_rsp_valid[TC_PORT_COPIES:TC_PORT_MISS];
  assign trk_tc_rsp                                = tc_rsp[TC_PORT_COPIES:TC_PORT_MISS];
  assign tc_rsp_ready[TC_PORT_COPIES:TC_PORT_MISS] = trk_tc_rsp_ready;

  // ---------------------------------------------------------------------------
  // Home filter port owners
  // ---------------------------------------------------------------------------

  // Former intake port is unused
  assign hf_req_valid[HF_PORT_INTAKE]              = 1'b0;
  assign hf_req[HF_PORT_INTAKE]                    = '0;
  assign hf_rsp_ready[HF_PORT_INTAKE]              = 1'b1;

  // Set-full answers of every port go to the tracker's recall victims. The
  // engine takes one bank's acquire answer a cycle, which is watched in
  // place of the former intake port.
  logic        [HF_NUM_REQ-1:0] hf_watch_valid;
  tsy_hf_rsp_t [HF_NUM_REQ-1:0] hf_watch;

  always_comb begin
    hf_watch_valid                 = hf_rsp_valid[HF_NUM_REQ-1:0] & hf_rsp_ready[HF_NUM_REQ-1:0];
    hf_watch                       = hf_rsp[HF_NUM_REQ-1:0];
    hf_watch_valid[HF_PORT_INTAKE] = 1'b0;
    hf_watch[HF_PORT_INTAKE]       = '0;
    for (int bank = 0; bank < HF_BANKS; bank++) begin
      if (hf_ik_rsp_valid[bank] && hf_ik_rsp_ready[bank]) begin
        hf_watch_valid[HF_PORT_INTAKE] = 1'b1;
        hf_watch[HF_PORT_INTAKE]       = hf_ik_rsp[bank];
      end
    end
  end

  assign hf_req_valid[HF_PORT_ENGINE]    = rqe_hf_req_valid[RQE_HF_ENGINE];
  assign hf_req[HF_PORT_ENGINE]          = rqe_hf_req[RQE_HF_ENGINE];
  assign rqe_hf_req_ready[RQE_HF_ENGINE] = hf_req_ready[HF_PORT_ENGINE];
  assign rqe_hf_rsp_valid[RQE_HF_ENGINE] = hf_rsp_valid[HF_PORT_ENGINE];
  assign rqe_hf_rsp[RQE_HF_ENGINE]       = hf_rsp[HF_PORT_ENGINE];
  assign hf_rsp_ready[HF_PORT_ENGINE]    = rqe_hf_rsp_ready[RQE_HF_ENGINE];

  // ===========================================================================
  // Persistent table
  // ===========================================================================

  tsy_ptable u_ptable (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .persist_valid_i      (dlv_valid[DLV_PER]),
      .persist_ready_o      (dlv_ready[DLV_PER]),
      .persist_pkt_i        (dlv_pkt[DLV_PER]),
      .inject_valid_o       (inj_valid[INJ_PER]),
      .inject_ready_i       (inj_ready[INJ_PER]),
      .inject_pkt_o         (inj_pkt[INJ_PER]),
      .miss_valid_i         (miss_valid),
      .miss_ready_o         (miss_ready),
      .miss_deactivate_i    (miss_deactivate),
      .miss_slot_i          (miss_slot),
      .miss_write_i         (miss_write),
      .miss_addr_i          (miss_addr),
      .recall_valid_i       (recall_valid),
      .recall_ready_o       (recall_ready),
      .recall_deactivate_i  (recall_deactivate),
      .recall_addr_i        (recall_addr),
      .lookup_valid_i       (lookup_valid),
      .lookup_addr_i        (lookup_addr),
      .lookup_result_valid_o(lookup_result_valid),
      .lookup_active_o      (lookup_active),
      .lookup_socket_o      (lookup_socket),
      .lookup_slot_o        (lookup_slot),
      .lookup_write_o       (lookup_write),
      .query_valid_i        (query_valid),
      .query_addr_i         (query_addr),
      .query_result_valid_o (query_result_valid),
      .query_marked_o       (query_marked),
      .idle_o               (ptable_idle),
      .action_valid_o       (table_action_valid),
      .action_ready_i       (table_action_ready),
      .action_o             (table_action)
  );

  // The kicks of arrival and the tracker share the engine's kick port
  tsy_scb_merge #(
      .NUM_SRC  (2),
      .payload_t(tsy_ptable_action_t)
  ) u_kick_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   ({tracker_kick_valid, arrival_kick_valid}),
      .src_ready_o   ({tracker_kick_ready, arrival_kick_ready}),
      .src_pkt_i     ({tracker_kick, arrival_kick}),
      .merged_valid_o(kick_valid),
      .merged_ready_i(kick_ready),
      .merged_pkt_o  (kick)
  );

  // ===========================================================================
  // Request tracker
  // ===========================================================================

  tsy_req_tracker #(
      .TC_LINES_INST(TC_LINES_INST)
  ) u_tracker (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .socket_id_i            (socket_id_i),
      .home_lsb_i             (home_lsb),
      .req_timeout_i          (req_timeout),
      .req_valid_i            (tracker_req_valid),
      .req_ready_o            (tracker_req_ready),
      .req_i                  (tracker_req),
      .home_snoop_valid_i     (tracker_home_snoop_valid),
      .home_snoop_ready_o     (tracker_home_snoop_ready),
      .home_snoop_i           (tracker_home_snoop),
      .ack_valid_i            (tracker_ack_valid),
      .ack_ready_o            (tracker_ack_ready),
      .ack_i                  (tracker_ack),
      .write_data_valid_i     (tracker_write_data_valid),
      .write_data_ready_o     (tracker_write_data_ready),
      .write_data_i           (tracker_write_data),
      .rsp_valid_o            (tracker_rsp_valid),
      .rsp_ready_i            (tracker_rsp_ready),
      .rsp_o                  (tracker_rsp),
      .home_rsp_valid_o       (tracker_home_rsp_valid),
      .home_rsp_ready_i       (tracker_home_rsp_ready),
      .home_rsp_o             (tracker_home_rsp),
      .data_valid_o           (tracker_data_valid),
      .data_ready_i           (tracker_data_ready),
      .data_o                 (tracker_data),
      .home_data_valid_o      (tracker_home_data_valid),
      .home_data_ready_i      (tracker_home_data_ready),
      .home_data_o            (tracker_home_data),
      .snoop_valid_o          (tracker_snoop_valid),
      .snoop_ready_i          (tracker_snoop_ready),
      .snoop_o                (tracker_snoop),
      .snoop_done_valid_i     (tracker_snoop_done_valid),
      .snoop_done_ready_o     (tracker_snoop_done_ready),
      .snoop_done_i           (tracker_snoop_done),
      .tc_req_valid_o         (trk_tc_req_valid),
      .tc_req_ready_i         (trk_tc_req_ready),
      .tc_req_o               (trk_tc_req),
      .tc_rsp_valid_i         (trk_tc_rsp_valid),
      .tc_rsp_ready_o         (trk_tc_rsp_ready),
      .tc_rsp_i               (trk_tc_rsp),
      .tc_post_valid_i        (tc_post_valid),
      .tc_post_addr_i         (tc_post_addr),
      .tc_freed_i             (tc_freed),
      .hf_req_valid_o         (hf_req_valid[HF_PORT_HOME]),
      .hf_req_ready_i         (hf_req_ready[HF_PORT_HOME]),
      .hf_req_o               (hf_req[HF_PORT_HOME]),
      .hf_rsp_valid_i         (hf_rsp_valid[HF_PORT_HOME]),
      .hf_rsp_ready_o         (hf_rsp_ready[HF_PORT_HOME]),
      .hf_rsp_i               (hf_rsp[HF_PORT_HOME]),
      .inject_req_valid_o     (inj_valid[INJ_REQ]),
      .inject_req_ready_i     (inj_ready[INJ_REQ]),
      .inject_req_o           (inj_pkt[INJ_REQ]),
      .inject_wb_valid_o      (wb_valid[WB_FROM_TRACKER]),
      .inject_wb_ready_i      (wb_ready[WB_FROM_TRACKER]),
      .inject_wb_o            (wb_pkt[WB_FROM_TRACKER]),
      .inject_rsp_valid_o     (rsp_src_valid[1]),
      .inject_rsp_ready_i     (rsp_src_ready[1]),
      .inject_rsp_o           (rsp_src_pkt[1]),
      .tokens_valid_i         (tokens_valid),
      .tokens_ready_o         (tokens_ready),
      .tokens_i               (tokens),
      .cancel_valid_o         (cancel_valid),
      .cancel_ready_i         (cancel_ready),
      .cancel_o               (cancel),
      .done_valid_o           (tracker_done_valid),
      .done_entry_o           (tracker_done_entry),
      .engine_done_valid_i    (engine_done_valid),
      .engine_done_entry_i    (engine_done_entry),
      .home_write_valid_o     (home_write_valid),
      .home_write_ready_i     (home_write_ready),
      .home_write_o           (home_write),
      .home_write_done_valid_i(home_write_done_valid),
      .home_write_done_entry_i(home_write_done_entry),
      .miss_valid_o           (miss_valid),
      .miss_ready_i           (miss_ready),
      .miss_deactivate_o      (miss_deactivate),
      .miss_slot_o            (miss_slot),
      .miss_write_o           (miss_write),
      .miss_addr_o            (miss_addr),
      .query_valid_o          (query_valid),
      .query_addr_o           (query_addr),
      .query_result_valid_i   (query_result_valid),
      .query_marked_i         (query_marked),
      .lookup_valid_o         (lookup_valid[PT_LOOKUP_TRACKER]),
      .lookup_addr_o          (lookup_addr[PT_LOOKUP_TRACKER]),
      .lookup_result_valid_i  (lookup_result_valid[PT_LOOKUP_TRACKER]),
      .lookup_active_i        (lookup_active[PT_LOOKUP_TRACKER]),
      .lookup_socket_i        (lookup_socket[PT_LOOKUP_TRACKER]),
      .lookup_slot_i          (lookup_slot[PT_LOOKUP_TRACKER]),
      .lookup_write_i         (lookup_write[PT_LOOKUP_TRACKER]),
      .yield_valid_i          (yield_valid),
      .yield_ready_o          (yield_ready),
      .yield_i                (yield),
      .kick_valid_o           (tracker_kick_valid),
      .kick_ready_i           (tracker_kick_ready),
      .kick_o                 (tracker_kick),
      .hf_watch_valid_i       (hf_watch_valid),
      .hf_watch_i             (hf_watch),
      .recall_valid_o         (recall_valid),
      .recall_ready_i         (recall_ready),
      .recall_deactivate_o    (recall_deactivate),
      .recall_addr_o          (recall_addr),
      .recall_o               (tracker_recall),
      .retry_o                (tracker_retry),
      .escalation_o           (tracker_escalation),
      .idle_o                 (tracker_idle)
  );

  // ===========================================================================
  // Request engine
  // ===========================================================================

  logic     [NUM_LANES-1:0][LANE_SINKS-1:0] engine_lane_valid;
  logic     [NUM_LANES-1:0][LANE_SINKS-1:0] engine_lane_ready;
  tsy_hdr_t [NUM_LANES-1:0][LANE_SINKS-1:0] engine_lane_hdr;

  // Request lanes carry only their header
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int unsigned QUEUE = int'(CQ_REQ0) + lane;

    assign engine_lane_valid[lane][0] = dlv_valid[QUEUE];
    assign engine_lane_hdr[lane][0]   = dlv_pkt[QUEUE].hdr;
    assign dlv_ready[QUEUE]           = engine_lane_ready[lane][0];

    assign engine_lane_valid[lane][1] = dlv_req2_valid[lane];
    assign engine_lane_hdr[lane][1]   = dlv_req2_pkt[lane].hdr;
    assign dlv_req2_ready[lane]       = engine_lane_ready[lane][1];
  end

  tsy_req_engine #(
      .TC_LINES_INST(TC_LINES_INST),
      .HF_LINES_INST(HF_LINES_INST)
  ) u_engine (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .home_lsb_i           (home_lsb),
      .req_timeout_i        (req_timeout),
      .req_valid_i          (engine_lane_valid),
      .req_ready_o          (engine_lane_ready),
      .req_i                (engine_lane_hdr),
      .tc_ik_req_valid_o    (tc_ik_req_valid),
      .tc_ik_req_ready_i    (tc_ik_req_ready),
      .tc_ik_req_o          (tc_ik_req),
      .tc_ik_rsp_valid_i    (tc_ik_rsp_valid),
      .tc_ik_rsp_ready_o    (tc_ik_rsp_ready),
      .tc_ik_rsp_i          (tc_ik_rsp),
      .hf_ik_req_valid_o    (hf_ik_req_valid),
      .hf_ik_req_ready_i    (hf_ik_req_ready),
      .hf_ik_req_o          (hf_ik_req),
      .hf_ik_rsp_valid_i    (hf_ik_rsp_valid),
      .hf_ik_rsp_ready_o    (hf_ik_rsp_ready),
      .hf_ik_rsp_i          (hf_ik_rsp),
      .tc_req_valid_o       (rqe_tc_req_valid),
      .tc_req_ready_i       (rqe_tc_req_ready),
      .tc_req_o             (rqe_tc_req),
      .tc_rsp_valid_i       (rqe_tc_rsp_valid),
      .tc_rsp_ready_o       (rqe_tc_rsp_ready),
      .tc_rsp_i             (rqe_tc_rsp),
      .hf_req_valid_o       (rqe_hf_req_valid),
      .hf_req_ready_i       (rqe_hf_req_ready),
      .hf_req_o             (rqe_hf_req),
      .hf_rsp_valid_i       (rqe_hf_rsp_valid),
      .hf_rsp_ready_o       (rqe_hf_rsp_ready),
      .hf_rsp_i             (rqe_hf_rsp),
      .hf_freed_i           (hf_freed),
      .mesh_req_valid_o     (engine_req_valid),
      .mesh_req_ready_i     (engine_req_ready),
      .mesh_req_o           (engine_req),
      .read_data_valid_i    (engine_read_data_valid),
      .read_data_ready_o    (engine_read_data_ready),
      .read_data_i          (engine_read_data),
      .write_ack_valid_i    (engine_write_ack_valid),
      .write_ack_ready_o    (engine_write_ack_ready),
      .write_ack_i          (engine_write_ack),
      .ack_valid_o          (engine_ack_valid),
      .ack_ready_i          (engine_ack_ready),
      .ack_o                (engine_ack),
      .write_data_valid_o   (engine_write_data_valid),
      .write_data_ready_i   (engine_write_data_ready),
      .write_data_o         (engine_write_data),
      .snoop_valid_o        (engine_snoop_valid),
      .snoop_ready_i        (engine_snoop_ready),
      .snoop_o              (engine_snoop),
      .snoop_done_valid_i   (engine_snoop_done_valid),
      .snoop_done_ready_o   (engine_snoop_done_ready),
      .snoop_done_i         (engine_snoop_done),
      .inject_rsp_valid_o   (rsp_src_valid[0]),
      .inject_rsp_ready_i   (rsp_src_ready[0]),
      .inject_rsp_o         (rsp_src_pkt[0]),
      .cancel_valid_i       (cancel_valid),
      .cancel_ready_o       (cancel_ready),
      .cancel_i             (cancel),
      .tracker_done_valid_i (tracker_done_valid),
      .tracker_done_entry_i (tracker_done_entry),
      .done_valid_o         (engine_done_valid),
      .done_entry_o         (engine_done_entry),
      .action_valid_i       (table_action_valid),
      .action_ready_o       (table_action_ready),
      .action_i             (table_action),
      .kick_valid_i         (kick_valid),
      .kick_ready_o         (kick_ready),
      .kick_i               (kick),
      .lookup_valid_o       (lookup_valid[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_addr_o        (lookup_addr[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_result_valid_i(lookup_result_valid[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_active_i      (lookup_active[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_socket_i      (lookup_socket[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_slot_i        (lookup_slot[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .lookup_write_i       (lookup_write[PT_LOOKUP_INTAKE0+:RQE_SOURCES]),
      .yield_valid_o        (yield_valid),
      .yield_ready_i        (yield_ready),
      .yield_o              (yield),
      .idle_o               (engine_idle)
  );

  // ===========================================================================
  // Token arrival
  // ===========================================================================

  tsy_token_arrival u_arrival (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .socket_id_i              (socket_id_i),
      .home_lsb_i               (home_lsb),
      .rsp_valid_i              (dlv_valid[DLV_RSP]),
      .rsp_ready_o              (dlv_ready[DLV_RSP]),
      .rsp_i                    (dlv_pkt[DLV_RSP]),
      .wb_valid_i               (dlv_valid[DLV_WB]),
      .wb_ready_o               (dlv_ready[DLV_WB]),
      .wb_i                     (dlv_pkt[DLV_WB]),
      .tc_req_valid_o           (tc_req_valid[TC_PORT_ARRIVAL]),
      .tc_req_ready_i           (tc_req_ready[TC_PORT_ARRIVAL]),
      .tc_req_o                 (tc_req[TC_PORT_ARRIVAL]),
      .tc_rsp_valid_i           (tc_rsp_valid[TC_PORT_ARRIVAL]),
      .tc_rsp_ready_o           (tc_rsp_ready[TC_PORT_ARRIVAL]),
      .tc_rsp_i                 (tc_rsp[TC_PORT_ARRIVAL]),
      .hf_req_valid_o           (hf_req_valid[HF_PORT_ARRIVAL]),
      .hf_req_ready_i           (hf_req_ready[HF_PORT_ARRIVAL]),
      .hf_req_o                 (hf_req[HF_PORT_ARRIVAL]),
      .hf_rsp_valid_i           (hf_rsp_valid[HF_PORT_ARRIVAL]),
      .hf_rsp_ready_o           (hf_rsp_ready[HF_PORT_ARRIVAL]),
      .hf_rsp_i                 (hf_rsp[HF_PORT_ARRIVAL]),
      .tokens_valid_o           (tokens_valid),
      .tokens_ready_i           (tokens_ready),
      .tokens_o                 (tokens),
      .inject_wb_valid_o        (wb_valid[WB_FROM_ARRIVAL]),
      .inject_wb_ready_i        (wb_ready[WB_FROM_ARRIVAL]),
      .inject_wb_o              (wb_pkt[WB_FROM_ARRIVAL]),
      .filter_req_valid_o       (filter_req_valid),
      .filter_req_ready_i       (filter_req_ready),
      .filter_req_o             (filter_req),
      .filter_write_data_valid_o(filter_write_data_valid),
      .filter_write_data_ready_i(filter_write_data_ready),
      .filter_write_data_o      (filter_write_data),
      .filter_write_ack_valid_i (filter_write_ack_valid),
      .filter_write_ack_ready_o (filter_write_ack_ready),
      .filter_write_ack_i       (filter_write_ack),
      .home_write_valid_i       (home_write_valid),
      .home_write_ready_o       (home_write_ready),
      .home_write_i             (home_write),
      .home_write_done_valid_o  (home_write_done_valid),
      .home_write_done_entry_o  (home_write_done_entry),
      .lookup_valid_o           (lookup_valid[PT_LOOKUP_ARRIVAL]),
      .lookup_addr_o            (lookup_addr[PT_LOOKUP_ARRIVAL]),
      .lookup_result_valid_i    (lookup_result_valid[PT_LOOKUP_ARRIVAL]),
      .lookup_active_i          (lookup_active[PT_LOOKUP_ARRIVAL]),
      .lookup_socket_i          (lookup_socket[PT_LOOKUP_ARRIVAL]),
      .lookup_slot_i            (lookup_slot[PT_LOOKUP_ARRIVAL]),
      .lookup_write_i           (lookup_write[PT_LOOKUP_ARRIVAL]),
      .kick_valid_o             (arrival_kick_valid),
      .kick_ready_i             (arrival_kick_ready),
      .kick_o                   (arrival_kick),
      .err_o                    (arrival_err),
      .idle_o                   (arrival_idle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_KNOWN(a_inj_valid_known, inj_valid, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_dlv_ready_known, dlv_ready, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_tc_req_valid_known, tc_req_valid, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_hf_req_valid_known, hf_req_valid, clk_i, rst_ni)
  `TSY_ASSERT(a_coh_err_known, !$isunknown
              ({coh_err[COH_ERR_TRACKER].valid, coh_err[COH_ERR_TCACHE].valid,
                coh_err[COH_ERR_ENGINE].valid, coh_err[COH_ERR_HFILTER].valid,
                coh_err[COH_ERR_MESH].valid}), clk_i, rst_ni)

endmodule
