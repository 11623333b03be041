// =============================================================================
// plane_mesh_if.sv : one socket's mesh port of the bridge
// =============================================================================

interface plane_mesh_if (
  input logic clk,
  input logic rst_n
);

  import plane_pkg::*;

  // Mesh to bridge, indexed by CH_REQ, CH_RSP, CH_SNP, CH_DAT
  logic   rx_valid [NUM_CH];
  mflit_t rx_flit  [NUM_CH];
  logic   rx_crd   [NUM_CH];

  // Bridge to mesh
  logic   tx_valid [NUM_CH];
  mflit_t tx_flit  [NUM_CH];
  logic   tx_crd   [NUM_CH];

endinterface
