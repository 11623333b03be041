// =============================================================================
// tsy_mesh_pkg.sv : mesh interface streams and transaction map
// =============================================================================

package tsy_mesh_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Channel sizes
  // ===========================================================================

  // Credits the bridge returns on each receive channel after reset
  localparam int unsigned MESH_CREDITS = 15;

  // HOME_LSB field of MESH_NODE
  localparam int unsigned HOME_LSB_BITS = 6;

  // ===========================================================================
  // Transactions started by the bridge
  // ===========================================================================

  // Engine reads and writes to the local home take the engine entry as txn.
  // Home filter writes take FILTER_TXN_BASE plus the write buffer index, and
  // cluster snoops take SNOOP_TXN_BASE plus the snoop slot. Transactions that
  // clusters or the home start keep their own txn in every answer.
  localparam int unsigned FILTER_TXN_BASE = RQE_ENTRIES;
  localparam int unsigned FILTER_WBUFS = 32;
  localparam int unsigned FILTER_WBUF_W = 5;
  localparam int unsigned SNOOP_TXN_BASE = FILTER_TXN_BASE + FILTER_WBUFS;
  localparam int unsigned SNOOP_SLOTS = 32;
  localparam int unsigned SNOOP_SLOT_W = 5;

  // ===========================================================================
  // Errors reported to the control unit
  // ===========================================================================

  localparam int unsigned MESH_ERR_CODE_W = 5;

  typedef enum logic [MESH_ERR_CODE_W-1:0] {
    MESH_ERR_BAD_REQUEST = 5'h11,
    MESH_ERR_NOT_JOINED  = 5'h12
  } tsy_mesh_err_code_e;

  // One refused cluster request, valid for one cycle
  typedef struct packed {
    logic                   valid;
    tsy_mesh_err_code_e     code;
    logic [NODE_ID_W-1:0]   node;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_mesh_err_t;

  // ===========================================================================
  // Inbound streams
  // ===========================================================================

  // Cluster request that passed the checks, to the tracker
  typedef struct packed {
    logic [CLUSTER_W-1:0]   cluster;
    logic [TXN_ID_W-1:0]    txn;
    tsy_mreq_op_e           opcode;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_mesh_creq_t;

  // Home snoop, to the tracker's home-snoop reserve
  typedef struct packed {
    logic [TXN_ID_W-1:0]    txn;
    tsy_msnp_op_e           opcode;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_mesh_hsnp_t;

  // CompAck of a cluster, to the tracker
  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic [TXN_ID_W-1:0]  txn;
  } tsy_mesh_cack_t;

  // WriteData of a cluster write-back, to the tracker
  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic [TXN_ID_W-1:0]  txn;
    logic                 dirty;
    logic                 poison;
    logic [LINE_W-1:0]    data;
  } tsy_mesh_cwdat_t;

  // CompData of an engine read, from the local home
  typedef struct packed {
    logic [RQE_IDX_W-1:0] entry;
    tsy_mstate_e          state;
    logic                 dirty;
    logic                 poison;
    logic [LINE_W-1:0]    data;
  } tsy_mesh_erdat_t;

  // ===========================================================================
  // Outbound streams
  // ===========================================================================

  // Engine read or write request to the local home
  typedef struct packed {
    logic [RQE_IDX_W-1:0]   entry;
    tsy_mreq_op_e           opcode;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_mesh_ereq_t;

  // Home filter write request to the local home
  typedef struct packed {
    logic [FILTER_WBUF_W-1:0] wbuf;
    logic [LINE_ADDR_W-1:0]   addr;
  } tsy_mesh_freq_t;

  // Tracker response to a cluster (Comp, Retry, Error)
  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic [TXN_ID_W-1:0]  txn;
    tsy_mrsp_op_e         opcode;
    tsy_mstate_e          state;
    logic                 dirty;
  } tsy_mesh_crsp_t;

  // Tracker answer to a home snoop without data (SnpResp, Retry)
  typedef struct packed {
    logic [TXN_ID_W-1:0] txn;
    tsy_mrsp_op_e        opcode;
    tsy_mstate_e         state;
    logic                dirty;
  } tsy_mesh_hrsp_t;

  // Tracker CompData to a cluster
  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic [TXN_ID_W-1:0]  txn;
    tsy_mstate_e          state;
    logic                 dirty;
    logic                 poison;
    logic [LINE_W-1:0]    data;
  } tsy_mesh_cdat_t;

  // Tracker SnpRespData to the local home
  typedef struct packed {
    logic [TXN_ID_W-1:0] txn;
    tsy_mstate_e         state;
    logic                dirty;
    logic                poison;
    logic [LINE_W-1:0]   data;
  } tsy_mesh_hdat_t;

  // Engine WriteData to the local home
  typedef struct packed {
    logic [RQE_IDX_W-1:0] entry;
    logic                 dirty;
    logic                 poison;
    logic [LINE_W-1:0]    data;
  } tsy_mesh_ewdat_t;

  // Home filter WriteData to the local home
  typedef struct packed {
    logic [FILTER_WBUF_W-1:0] wbuf;
    logic                     dirty;
    logic                     poison;
    logic [LINE_W-1:0]        data;
  } tsy_mesh_fwdat_t;

  // ===========================================================================
  // Snoop fan-out
  // ===========================================================================

  // One snoop of every cluster in presence
  typedef struct packed {
    logic [AGENT_IDX_W-1:0]  id;
    tsy_msnp_op_e            opcode;
    logic [NUM_CLUSTERS-1:0] presence;
    logic [LINE_ADDR_W-1:0]  addr;
  } tsy_mesh_snp_req_t;

  // Merged answers of one snoop request
  typedef struct packed {
    logic [AGENT_IDX_W-1:0]         id;
    logic [LINE_ADDR_W-1:0]         addr;
    logic                           has_data;
    logic                           dirty;
    logic                           poison;
    tsy_mstate_e [NUM_CLUSTERS-1:0] states;
    logic [LINE_W-1:0]              data;
  } tsy_mesh_snp_done_t;

  // ===========================================================================
  // Checks of a cluster request
  // ===========================================================================

  // Home socket of a line, PA[HOME_LSB+2:HOME_LSB] with the offset bits zero
  function automatic logic [SOCKET_W-1:0] home_of(logic [LINE_ADDR_W-1:0] addr,
                                                  logic [HOME_LSB_BITS-1:0] home_lsb);
    logic        [SOCKET_W-1:0] home;
    int unsigned                bit_pos;
    home = '0;
    for (int unsigned b = 0; b < SOCKET_W; b++) begin
      bit_pos = 32'(home_lsb) + b;
      if ((bit_pos >= LINE_OFFSET_W) && (bit_pos < PA_W)) begin
        home[b] = addr[bit_pos-LINE_OFFSET_W];
      end
    end
    return home;
  endfunction

endpackage
