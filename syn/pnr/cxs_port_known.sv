// =============================================================================
// cxs_port_known.sv : CXS port control outputs known out of reset
// =============================================================================

// Bound to tsy_cxs_port in the gate-level run, which starts every flop at X.
// From the second edge after the reset is released, every control output must
// be 0 or 1 on each rising clock edge.
module cxs_port_known
  import tsy_pkg::tsy_link_err_t;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic          [1:0] tx_state_o,
    input logic          [1:0] rx_state_o,
    input logic                tx_deact_hint_o,
    input logic                halt_o,
    input tsy_link_err_t       err_o,
    input logic                tx_flit_ready_o,
    input logic                rx_flit_valid_o,
    input logic                cxs_tx_valid_o,
    input logic                cxs_tx_validchk_o,
    input logic                cxs_tx_crdrtn_o,
    input logic                cxs_tx_crdrtnchk_o,
    input logic                cxs_tx_activereq_o,
    input logic                cxs_tx_activereqchk_o,
    input logic                cxs_rx_crdgnt_o,
    input logic                cxs_rx_crdgntchk_o,
    input logic                cxs_rx_activeack_o,
    input logic                cxs_rx_activeackchk_o,
    input logic                cxs_rx_deacthint_o
);

  localparam int unsigned CONTROL_W = 19 + $bits(tsy_link_err_t);

  logic [CONTROL_W-1:0] control;
  int unsigned cycles_out_of_reset;
  int unsigned edges_checked;

  assign control = {
    tx_state_o,
    rx_state_o,
    tx_deact_hint_o,
    halt_o,
    err_o,
    tx_flit_ready_o,
    rx_flit_valid_o,
    cxs_tx_valid_o,
    cxs_tx_validchk_o,
    cxs_tx_crdrtn_o,
    cxs_tx_crdrtnchk_o,
    cxs_tx_activereq_o,
    cxs_tx_activereqchk_o,
    cxs_rx_crdgnt_o,
    cxs_rx_crdgntchk_o,
    cxs_rx_activeack_o,
    cxs_rx_activeackchk_o,
    cxs_rx_deacthint_o
  };

  // Count of edges since release
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < 2) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  // Control outputs known
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && cycles_out_of_reset >= 1) begin
      edges_checked <= edges_checked + 1;
      if ($isunknown(control)) begin
        $error("%m: control output unknown out of reset: %b", control);
      end
    end
  end

  initial edges_checked = 0;

  final begin
    if (edges_checked == 0) begin
      $error("%m: no edge out of reset was checked");
    end else begin
      $display("%m: %0d edges out of reset with every control output known", edges_checked);
    end
  end

endmodule

bind tsy_cxs_port cxs_port_known known (.*);
