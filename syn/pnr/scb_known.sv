// =============================================================================
// scb_known.sv : bridge control outputs known out of reset
// =============================================================================

// Bound to tsy_scb in the gate-level run, which starts every flop at X. From
// the second edge after the reset is released, every control output must be 0
// or 1 on each rising clock edge. Flits, CXS data and control words and APB
// read data are payload and are left out.
module scb_known
  import tsy_pkg::NUM_PORTS;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 irq_o,
    input logic                 mesh_rx_req_crd_o,
    input logic                 mesh_rx_rsp_crd_o,
    input logic                 mesh_rx_snp_crd_o,
    input logic                 mesh_rx_dat_crd_o,
    input logic                 mesh_tx_req_valid_o,
    input logic                 mesh_tx_rsp_valid_o,
    input logic                 mesh_tx_snp_valid_o,
    input logic                 mesh_tx_dat_valid_o,
    input logic [NUM_PORTS-1:0] cxs_tx_valid_o,
    input logic [NUM_PORTS-1:0] cxs_tx_validchk_o,
    input logic [NUM_PORTS-1:0] cxs_tx_crdrtn_o,
    input logic [NUM_PORTS-1:0] cxs_tx_crdrtnchk_o,
    input logic [NUM_PORTS-1:0] cxs_tx_activereq_o,
    input logic [NUM_PORTS-1:0] cxs_tx_activereqchk_o,
    input logic [NUM_PORTS-1:0] cxs_rx_crdgnt_o,
    input logic [NUM_PORTS-1:0] cxs_rx_crdgntchk_o,
    input logic [NUM_PORTS-1:0] cxs_rx_activeack_o,
    input logic [NUM_PORTS-1:0] cxs_rx_activeackchk_o,
    input logic [NUM_PORTS-1:0] cxs_rx_deacthint_o,
    input logic                 pready_o,
    input logic                 pslverr_o
);

  localparam int unsigned REPORT_LIMIT = 10;

  int unsigned edges_out_of_reset;
  int unsigned edges_checked;
  int unsigned edges_unknown;

  // Names of the unknown outputs of one edge
  function automatic string unknown_names();
    string names;
    names = "";
    if ($isunknown(irq_o)) names = {names, " irq_o"};
    if ($isunknown(mesh_rx_req_crd_o)) names = {names, " mesh_rx_req_crd_o"};
    if ($isunknown(mesh_rx_rsp_crd_o)) names = {names, " mesh_rx_rsp_crd_o"};
    if ($isunknown(mesh_rx_snp_crd_o)) names = {names, " mesh_rx_snp_crd_o"};
    if ($isunknown(mesh_rx_dat_crd_o)) names = {names, " mesh_rx_dat_crd_o"};
    if ($isunknown(mesh_tx_req_valid_o)) names = {names, " mesh_tx_req_valid_o"};
    if ($isunknown(mesh_tx_rsp_valid_o)) names = {names, " mesh_tx_rsp_valid_o"};
    if ($isunknown(mesh_tx_snp_valid_o)) names = {names, " mesh_tx_snp_valid_o"};
    if ($isunknown(mesh_tx_dat_valid_o)) names = {names, " mesh_tx_dat_valid_o"};
    if ($isunknown(cxs_tx_valid_o)) names = {names, " cxs_tx_valid_o"};
    if ($isunknown(cxs_tx_validchk_o)) names = {names, " cxs_tx_validchk_o"};
    if ($isunknown(cxs_tx_crdrtn_o)) names = {names, " cxs_tx_crdrtn_o"};
    if ($isunknown(cxs_tx_crdrtnchk_o)) names = {names, " cxs_tx_crdrtnchk_o"};
    if ($isunknown(cxs_tx_activereq_o)) names = {names, " cxs_tx_activereq_o"};
    if ($isunknown(cxs_tx_activereqchk_o)) names = {names, " cxs_tx_activereqchk_o"};
    if ($isunknown(cxs_rx_crdgnt_o)) names = {names, " cxs_rx_crdgnt_o"};
    if ($isunknown(cxs_rx_crdgntchk_o)) names = {names, " cxs_rx_crdgntchk_o"};
    if ($isunknown(cxs_rx_activeack_o)) names = {names, " cxs_rx_activeack_o"};
    if ($isunknown(cxs_rx_activeackchk_o)) names = {names, " cxs_rx_activeackchk_o"};
    if ($isunknown(cxs_rx_deacthint_o)) names = {names, " cxs_rx_deacthint_o"};
    if ($isunknown(pready_o)) names = {names, " pready_o"};
    if ($isunknown(pslverr_o)) names = {names, " pslverr_o"};
    return names;
  endfunction

  // Count of edges since release
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) begin
      edges_out_of_reset <= 0;
    end else if (edges_out_of_reset < 2) begin
      edges_out_of_reset <= edges_out_of_reset + 1;
    end
  end

  // Control outputs known
  always @(posedge clk_i) begin
    string names;
    if (rst_ni === 1'b1 && edges_out_of_reset >= 1) begin
      edges_checked <= edges_checked + 1;
      names = unknown_names();
      if (names != "") begin
        edges_unknown <= edges_unknown + 1;
        if (edges_unknown < REPORT_LIMIT) begin
          $error("%m: edge %0d out of reset, time %0t: unknown%s", edges_checked + 1, $time, names);
        end
      end
    end
  end

  initial begin
    edges_checked = 0;
    edges_unknown = 0;
  end

  final begin
    if (edges_checked == 0) begin
      $error("%m: no edge out of reset was checked");
    end else if (edges_unknown != 0) begin
      $error("%m: %0d of %0d edges out of reset had an unknown control output", edges_unknown,
             edges_checked);
    end else begin
      $display("%m: %0d edges out of reset with every control output known", edges_checked);
    end
  end

endmodule

bind tsy_scb scb_known known (.*);
