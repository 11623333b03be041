// =============================================================================
// plane_scb.sv : bridge of the plane tests at their array sizes
// =============================================================================

module plane_scb
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_ctrl_pkg::*;
  import tsy_coh_pkg::*;
(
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

  // No parameters, so the simulator can build it once for all eight bridges
  tsy_scb #(
      .TC_LINES_INST(4096),
      .HF_LINES_INST(4096)
  ) u_scb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .plane_id_i           (plane_id_i),
      .irq_o                (irq_o),
      .mesh_rx_req_valid_i  (mesh_rx_req_valid_i),
      .mesh_rx_req_flit_i   (mesh_rx_req_flit_i),
      .mesh_rx_req_crd_o    (mesh_rx_req_crd_o),
      .mesh_rx_rsp_valid_i  (mesh_rx_rsp_valid_i),
      .mesh_rx_rsp_flit_i   (mesh_rx_rsp_flit_i),
      .mesh_rx_rsp_crd_o    (mesh_rx_rsp_crd_o),
      .mesh_rx_snp_valid_i  (mesh_rx_snp_valid_i),
      .mesh_rx_snp_flit_i   (mesh_rx_snp_flit_i),
      .mesh_rx_snp_crd_o    (mesh_rx_snp_crd_o),
      .mesh_rx_dat_valid_i  (mesh_rx_dat_valid_i),
      .mesh_rx_dat_flit_i   (mesh_rx_dat_flit_i),
      .mesh_rx_dat_crd_o    (mesh_rx_dat_crd_o),
      .mesh_tx_req_valid_o  (mesh_tx_req_valid_o),
      .mesh_tx_req_flit_o   (mesh_tx_req_flit_o),
      .mesh_tx_req_crd_i    (mesh_tx_req_crd_i),
      .mesh_tx_rsp_valid_o  (mesh_tx_rsp_valid_o),
      .mesh_tx_rsp_flit_o   (mesh_tx_rsp_flit_o),
      .mesh_tx_rsp_crd_i    (mesh_tx_rsp_crd_i),
      .mesh_tx_snp_valid_o  (mesh_tx_snp_valid_o),
      .mesh_tx_snp_flit_o   (mesh_tx_snp_flit_o),
      .mesh_tx_snp_crd_i    (mesh_tx_snp_crd_i),
      .mesh_tx_dat_valid_o  (mesh_tx_dat_valid_o),
      .mesh_tx_dat_flit_o   (mesh_tx_dat_flit_o),
      .mesh_tx_dat_crd_i    (mesh_tx_dat_crd_i),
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
      .cxs_rx_deacthint_o   (cxs_rx_deacthint_o),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .pready_o             (pready_o),
      .prdata_o             (prdata_o),
      .pslverr_o            (pslverr_o)
  );

endmodule
