// =============================================================================
// plane_bridge.sv : one bridge instance on its socket's mesh port
// =============================================================================

module plane_bridge
  import tsy_pkg::*;
  import plane_pkg::*;
#(
  parameter int unsigned TC_LINES_INST = TC_LINES,
  parameter int unsigned HF_LINES_INST = HF_LINES
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic [SOCKET_W-1:0]                     socket_id_i,
  output logic                                    irq_o,

  plane_mesh_if                                   mesh,

  output logic [NUM_PORTS-1:0]                    cxs_tx_valid_o,
  output logic [NUM_PORTS-1:0]                    cxs_tx_validchk_o,
  output logic [NUM_PORTS-1:0][FLIT_W-1:0]        cxs_tx_data_o,
  output logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_tx_datachk_o,
  output logic [NUM_PORTS-1:0][CXS_CNTL_W-1:0]    cxs_tx_cntl_o,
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
  input  logic [NUM_PORTS-1:0][FLIT_W-1:0]        cxs_rx_data_i,
  input  logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_rx_datachk_i,
  input  logic [NUM_PORTS-1:0][CXS_CNTL_W-1:0]    cxs_rx_cntl_i,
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

  input  logic                                    psel_i,
  input  logic                                    penable_i,
  input  logic                                    pwrite_i,
  input  logic [11:0]                             paddr_i,
  input  logic [31:0]                             pwdata_i,
  input  logic [3:0]                              pstrb_i,
  output logic                                    pready_o,
  output logic [31:0]                             prdata_o,
  output logic                                    pslverr_o,

  input  logic                                    tc_flip_i,
  input  logic                                    hf_flip_i,
  input  logic [31:0]                             tag_flip_bank_i,
  input  logic [31:0]                             tag_flip_set_i,
  input  logic                                    rx_flip_i,
  input  logic [31:0]                             rx_flip_port_i,
  input  logic                                    rx_flip_line_i,
  input  logic [31:0]                             flip_mask_i,
  output logic [31:0]                             rx_flip_count_o
);

  // Kept out of line, so the simulator builds the bridge once for all
  // eight sockets instead of once per socket
  /*verilator no_inline_module*/

  tsy_mreq_t tx_req_flit;
  tsy_mrsp_t tx_rsp_flit;
  tsy_msnp_t tx_snp_flit;
  tsy_mdat_t tx_dat_flit;
  logic      rx_req_crd;
  logic      rx_rsp_crd;
  logic      rx_snp_crd;
  logic      rx_dat_crd;
  logic      tx_req_valid;
  logic      tx_rsp_valid;
  logic      tx_snp_valid;
  logic      tx_dat_valid;

  assign mesh.rx_crd[CH_REQ]   = rx_req_crd;
  assign mesh.rx_crd[CH_RSP]   = rx_rsp_crd;
  assign mesh.rx_crd[CH_SNP]   = rx_snp_crd;
  assign mesh.rx_crd[CH_DAT]   = rx_dat_crd;
  assign mesh.tx_valid[CH_REQ] = tx_req_valid;
  assign mesh.tx_valid[CH_RSP] = tx_rsp_valid;
  assign mesh.tx_valid[CH_SNP] = tx_snp_valid;
  assign mesh.tx_valid[CH_DAT] = tx_dat_valid;
  assign mesh.tx_flit[CH_REQ]  = MFLIT_W'(tx_req_flit);
  assign mesh.tx_flit[CH_RSP]  = MFLIT_W'(tx_rsp_flit);
  assign mesh.tx_flit[CH_SNP]  = MFLIT_W'(tx_snp_flit);
  assign mesh.tx_flit[CH_DAT]  = MFLIT_W'(tx_dat_flit);

  // ---------------------------------------------------------------------------
  // Inputs copied late in the cycle
  // ---------------------------------------------------------------------------
  // The agents and links drive the bridge at several points of a cycle, and
  // the simulator evaluates the whole bridge again at each point where any
  // process of the testbench wakes. The bridge therefore sees copies taken
  // by two strobes: one late in every cycle, after the last drive and before
  // the next rising edge, and one early in a cycle with an APB access, so
  // that the driver reads prdata_o and pslverr_o in the same low phase.
  localparam int unsigned LATE_STROBE = CLOCK_PERIOD - 2;
  localparam int unsigned APB_STROBE  = 2;

  logic late_strobe;
  logic apb_strobe;

  initial begin
    late_strobe = 1'b0;
    forever begin
      @(posedge clk_i);
      #(LATE_STROBE);
      late_strobe = 1'b1;
      #1;
      late_strobe = 1'b0;
    end
  end

  initial begin
    apb_strobe = 1'b0;
    forever begin
      @(posedge clk_i);
      #(APB_STROBE);
      if (psel_i !== 1'b0) begin
        apb_strobe = 1'b1;
        #1;
        apb_strobe = 1'b0;
      end
    end
  end

  logic                                    rx_valid_late [NUM_CH];
  mflit_t                                  rx_flit_late  [NUM_CH];
  logic                                    tx_crd_late   [NUM_CH];
  logic [NUM_PORTS-1:0]                    tx_crdgnt_late;
  logic [NUM_PORTS-1:0]                    tx_crdgntchk_late;
  logic [NUM_PORTS-1:0]                    tx_activeack_late;
  logic [NUM_PORTS-1:0]                    tx_activeackchk_late;
  logic [NUM_PORTS-1:0]                    tx_deacthint_late;
  logic [NUM_PORTS-1:0]                    rx_valid_cxs_late;
  logic [NUM_PORTS-1:0]                    rx_validchk_late;
  logic [NUM_PORTS-1:0][FLIT_W-1:0]        rx_data_late;
  logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] rx_datachk_late;
  logic [NUM_PORTS-1:0][CXS_CNTL_W-1:0]    rx_cntl_late;
  logic [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] rx_cntlchk_late;
  logic [NUM_PORTS-1:0]                    rx_crdrtn_late;
  logic [NUM_PORTS-1:0]                    rx_crdrtnchk_late;
  logic [NUM_PORTS-1:0]                    rx_activereq_late;
  logic [NUM_PORTS-1:0]                    rx_activereqchk_late;
  logic                                    tc_flip_late;
  logic                                    hf_flip_late;
  logic [31:0]                             tag_flip_bank_late;
  logic [31:0]                             tag_flip_set_late;
  logic                                    rx_flip_late;
  logic [31:0]                             rx_flip_port_late;
  logic                                    rx_flip_line_late;
  logic [31:0]                             flip_mask_late;
  logic                                    psel_late;
  logic                                    penable_late;
  logic                                    pwrite_late;
  logic [11:0]                             paddr_late;
  logic [31:0]                             pwdata_late;
  logic [3:0]                              pstrb_late;

  always @(posedge late_strobe) begin
    rx_valid_late        <= mesh.rx_valid;
    rx_flit_late         <= mesh.rx_flit;
    tx_crd_late          <= mesh.tx_crd;
    tx_crdgnt_late       <= cxs_tx_crdgnt_i;
    tx_crdgntchk_late    <= cxs_tx_crdgntchk_i;
    tx_activeack_late    <= cxs_tx_activeack_i;
    tx_activeackchk_late <= cxs_tx_activeackchk_i;
    tx_deacthint_late    <= cxs_tx_deacthint_i;
    rx_valid_cxs_late    <= cxs_rx_valid_i;
    rx_validchk_late     <= cxs_rx_validchk_i;
    rx_data_late         <= cxs_rx_data_i;
    rx_datachk_late      <= cxs_rx_datachk_i;
    rx_cntl_late         <= cxs_rx_cntl_i;
    rx_cntlchk_late      <= cxs_rx_cntlchk_i;
    rx_crdrtn_late       <= cxs_rx_crdrtn_i;
    rx_crdrtnchk_late    <= cxs_rx_crdrtnchk_i;
    rx_activereq_late    <= cxs_rx_activereq_i;
    rx_activereqchk_late <= cxs_rx_activereqchk_i;
    tc_flip_late         <= tc_flip_i;
    hf_flip_late         <= hf_flip_i;
    tag_flip_bank_late   <= tag_flip_bank_i;
    tag_flip_set_late    <= tag_flip_set_i;
    rx_flip_late         <= rx_flip_i;
    rx_flip_port_late    <= rx_flip_port_i;
    rx_flip_line_late    <= rx_flip_line_i;
    flip_mask_late       <= flip_mask_i;
  end

  always @(posedge late_strobe or posedge apb_strobe) begin
    psel_late    <= psel_i;
    penable_late <= penable_i;
    pwrite_late  <= pwrite_i;
    paddr_late   <= paddr_i;
    pwdata_late  <= pwdata_i;
    pstrb_late   <= pstrb_i;
  end

  // Probes of the throughput report, read by hierarchical name
  logic                                                probe_retry;
  logic [HF_BANKS-1:0]                                 probe_full;
  logic [HF_BANKS-1:0]                                 probe_set_busy;
  logic [HF_BANKS-1:0][LINE_ADDR_W-1:0]                probe_full_line;
  logic [tsy_hfilter_pkg::HF_NUM_REQ-1:0]              probe_port_full;
  logic                                                probe_lost;
  logic                                                probe_table_resend;

  plane_scb u_scb (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .socket_id_i           (socket_id_i),
    .plane_id_i            (PLANE_W'(0)),
    .irq_o                 (irq_o),
    .mesh_rx_req_valid_i   (rx_valid_late[CH_REQ]),
    .mesh_rx_req_flit_i    (tsy_mreq_t'(rx_flit_late[CH_REQ][$bits(tsy_mreq_t)-1:0])),
    .mesh_rx_req_crd_o     (rx_req_crd),
    .mesh_rx_rsp_valid_i   (rx_valid_late[CH_RSP]),
    .mesh_rx_rsp_flit_i    (tsy_mrsp_t'(rx_flit_late[CH_RSP][$bits(tsy_mrsp_t)-1:0])),
    .mesh_rx_rsp_crd_o     (rx_rsp_crd),
    .mesh_rx_snp_valid_i   (rx_valid_late[CH_SNP]),
    .mesh_rx_snp_flit_i    (tsy_msnp_t'(rx_flit_late[CH_SNP][$bits(tsy_msnp_t)-1:0])),
    .mesh_rx_snp_crd_o     (rx_snp_crd),
    .mesh_rx_dat_valid_i   (rx_valid_late[CH_DAT]),
    .mesh_rx_dat_flit_i    (tsy_mdat_t'(rx_flit_late[CH_DAT])),
    .mesh_rx_dat_crd_o     (rx_dat_crd),
    .mesh_tx_req_valid_o   (tx_req_valid),
    .mesh_tx_req_flit_o    (tx_req_flit),
    .mesh_tx_req_crd_i     (tx_crd_late[CH_REQ]),
    .mesh_tx_rsp_valid_o   (tx_rsp_valid),
    .mesh_tx_rsp_flit_o    (tx_rsp_flit),
    .mesh_tx_rsp_crd_i     (tx_crd_late[CH_RSP]),
    .mesh_tx_snp_valid_o   (tx_snp_valid),
    .mesh_tx_snp_flit_o    (tx_snp_flit),
    .mesh_tx_snp_crd_i     (tx_crd_late[CH_SNP]),
    .mesh_tx_dat_valid_o   (tx_dat_valid),
    .mesh_tx_dat_flit_o    (tx_dat_flit),
    .mesh_tx_dat_crd_i     (tx_crd_late[CH_DAT]),
    .cxs_tx_valid_o        (cxs_tx_valid_o),
    .cxs_tx_validchk_o     (cxs_tx_validchk_o),
    .cxs_tx_data_o         (cxs_tx_data_o),
    .cxs_tx_datachk_o      (cxs_tx_datachk_o),
    .cxs_tx_cntl_o         (cxs_tx_cntl_o),
    .cxs_tx_cntlchk_o      (cxs_tx_cntlchk_o),
    .cxs_tx_crdgnt_i       (tx_crdgnt_late),
    .cxs_tx_crdgntchk_i    (tx_crdgntchk_late),
    .cxs_tx_crdrtn_o       (cxs_tx_crdrtn_o),
    .cxs_tx_crdrtnchk_o    (cxs_tx_crdrtnchk_o),
    .cxs_tx_activereq_o    (cxs_tx_activereq_o),
    .cxs_tx_activereqchk_o (cxs_tx_activereqchk_o),
    .cxs_tx_activeack_i    (tx_activeack_late),
    .cxs_tx_activeackchk_i (tx_activeackchk_late),
    .cxs_tx_deacthint_i    (tx_deacthint_late),
    .cxs_rx_valid_i        (rx_valid_cxs_late),
    .cxs_rx_validchk_i     (rx_validchk_late),
    .cxs_rx_data_i         (rx_data_late),
    .cxs_rx_datachk_i      (rx_datachk_late),
    .cxs_rx_cntl_i         (rx_cntl_late),
    .cxs_rx_cntlchk_i      (rx_cntlchk_late),
    .cxs_rx_crdgnt_o       (cxs_rx_crdgnt_o),
    .cxs_rx_crdgntchk_o    (cxs_rx_crdgntchk_o),
    .cxs_rx_crdrtn_i       (rx_crdrtn_late),
    .cxs_rx_crdrtnchk_i    (rx_crdrtnchk_late),
    .cxs_rx_activereq_i    (rx_activereq_late),
    .cxs_rx_activereqchk_i (rx_activereqchk_late),
    .cxs_rx_activeack_o    (cxs_rx_activeack_o),
    .cxs_rx_activeackchk_o (cxs_rx_activeackchk_o),
    .cxs_rx_deacthint_o    (cxs_rx_deacthint_o),
    .psel_i                (psel_late),
    .penable_i             (penable_late),
    .pwrite_i              (pwrite_late),
    .paddr_i               (paddr_late),
    .pwdata_i              (pwdata_late),
    .pstrb_i               (pstrb_late),
    .pprot_i               (3'b000),
    .pready_o              (pready_o),
    .prdata_o              (prdata_o),
    .pslverr_o             (pslverr_o),
    .tc_flip_i             (tc_flip_late),
    .hf_flip_i             (hf_flip_late),
    .tag_flip_bank_i       (tag_flip_bank_late),
    .tag_flip_set_i        (tag_flip_set_late),
    .rx_flip_i             (rx_flip_late),
    .rx_flip_port_i        (rx_flip_port_late),
    .rx_flip_line_i        (rx_flip_line_late),
    .flip_mask_i           (flip_mask_late),
    .rx_flip_count_o       (rx_flip_count_o),
    .probe_retry_o         (probe_retry),
    .probe_full_o          (probe_full),
    .probe_set_busy_o      (probe_set_busy),
    .probe_full_line_o     (probe_full_line),
    .probe_port_full_o     (probe_port_full),
    .probe_lost_o          (probe_lost),
    .probe_table_resend_o  (probe_table_resend)
  );

endmodule
