// =============================================================================
// tsy_pkg.sv : shared types, sizes and encodings
// =============================================================================

package tsy_pkg;

  // ===========================================================================
  // System sizes
  // ===========================================================================

  localparam int unsigned NUM_SOCKETS   = 8;
  localparam int unsigned SOCKET_W      = 3;
  localparam int unsigned NUM_PLANES    = 4;
  localparam int unsigned PLANE_W       = 2;
  localparam int unsigned NUM_PORTS     = 3;
  localparam int unsigned PORT_W        = 2;
  localparam int unsigned NUM_CLUSTERS  = 16;
  localparam int unsigned CLUSTER_W     = 4;
  localparam int unsigned NUM_TOKENS    = 8;
  localparam int unsigned TOKEN_W       = 4;

  // Addresses
  localparam int unsigned PA_W          = 52;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W   = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES    = 64;
  localparam int unsigned LINE_W        = 512;

  // ===========================================================================
  // Coherence structures
  // ===========================================================================

  // Request tracker (home proxy)
  localparam int unsigned TRK_ENTRIES      = 208;
  localparam int unsigned TRK_IDX_W        = 8;
  localparam int unsigned TRK_SNOOP_RSV    = 16;

  // Incoming request engine (request proxy)
  localparam int unsigned RQE_ENTRIES      = 96;
  localparam int unsigned RQE_IDX_W        = 7;
  localparam int unsigned RQE_PERSIST_RSV  = 8;

  // Local agent named by a token-cache or home-filter entry
  localparam int unsigned AGENT_IDX_W      = 8;

  // Requester tag on the link
  localparam int unsigned TAG_W            = 8;

  // Persistent-request table: four miss slots and one recall entry a socket
  localparam int unsigned PT_SLOTS         = 4;
  localparam int unsigned PT_ENTRIES       = PT_SLOTS + 1;
  localparam int unsigned PT_RECALL_SLOT   = PT_SLOTS;
  localparam int unsigned PSLOT_W          = 3;

  // Socket token cache
  localparam int unsigned TC_LINES         = 32768;
  localparam int unsigned TC_WAYS          = 16;
  localparam int unsigned TC_BANKS         = 16;
  localparam int unsigned TC_WAY_LIMIT_RST = 8;

  // Home token filter
  localparam int unsigned HF_LINES         = 32768;
  localparam int unsigned HF_WAYS          = 16;
  localparam int unsigned HF_BANKS         = 8;

  // Timers
  localparam int unsigned TIMEOUT_W        = 16;
  localparam int unsigned TIMEOUT_RST      = 1000;
  localparam int unsigned ATTEMPTS_PERSIST = 2;

  // ===========================================================================
  // Link side sizes
  // ===========================================================================

  localparam int unsigned FLIT_W           = 512;
  localparam int unsigned FLIT_BYTES       = 64;
  localparam int unsigned CHUNK_BYTES      = 16;
  localparam int unsigned CHUNKS_PER_FLIT  = 4;
  localparam int unsigned HDR_W            = 128;
  localparam int unsigned PKT_CHUNKS_HDR   = 1;
  localparam int unsigned PKT_CHUNKS_LINE  = 5;
  localparam int unsigned MAX_PKT_PER_FLIT = 2;

  // CXS port
  localparam int unsigned CXS_CNTL_W       = 18;
  localparam int unsigned CXS_DATACHK_W    = FLIT_BYTES;
  localparam int unsigned CXS_CNTLCHK_W    = 3;
  localparam int unsigned CXS_MAX_CREDIT   = 15;
  localparam int unsigned CXS_CREDIT_W     = 4;
  localparam int unsigned DEACT_TIMEOUT_W  = 16;

  // Receive buffer
  localparam int unsigned RXB_LAND_FLITS   = 16;
  localparam int unsigned RXB_HDR_BANKS    = 2;
  localparam int unsigned RXB_HDR_PER_BANK = 128;
  localparam int unsigned RXB_HDR_SLOTS    = RXB_HDR_BANKS * RXB_HDR_PER_BANK;
  localparam int unsigned RXB_HDR_IDX_W    = 7;
  localparam int unsigned RXB_DATA_SLOTS   = 64;
  localparam int unsigned RXB_DATA_IDX_W   = 6;

  // Credit queues: three request lanes, persistent, response, writeback
  localparam int unsigned NUM_CQ           = 6;
  localparam int unsigned CQ_W             = 3;
  localparam int unsigned NUM_LANES        = 3;
  localparam int unsigned LANE_W           = 2;
  localparam int unsigned LANE_SINKS       = 2;
  localparam int unsigned NUM_DQ           = 2;

  // Header slots reserved per credit queue, and the shared pool. A reserve
  // must fit the four-bit field of the link-up packet, so 15 at most.
  localparam int unsigned RXB_HDR_RSV_REQ  = 8;
  localparam int unsigned RXB_HDR_RSV_PER  = 8;
  localparam int unsigned RXB_HDR_RSV_RSP  = 15;
  localparam int unsigned RXB_HDR_RSV_WB   = 15;
  localparam int unsigned RXB_HDR_SHARED   = RXB_HDR_SLOTS - 3 * RXB_HDR_RSV_REQ
                                             - RXB_HDR_RSV_PER - RXB_HDR_RSV_RSP
                                             - RXB_HDR_RSV_WB;

  // Line slots reserved for response and writeback, and the shared pool
  localparam int unsigned RXB_DATA_RSV_RSP = 8;
  localparam int unsigned RXB_DATA_RSV_WB  = 8;
  localparam int unsigned RXB_DATA_SHARED  = RXB_DATA_SLOTS - RXB_DATA_RSV_RSP
                                             - RXB_DATA_RSV_WB;

  // Counts carried by one piggybacked credit-return field
  localparam int unsigned CRD_RTN_W        = 2;
  localparam int unsigned CRD_RTN_MAX      = 3;

  // ===========================================================================
  // Link packet encodings
  // ===========================================================================

  typedef enum logic [2:0] {
    CLS_REQ  = 3'd0,
    CLS_PER  = 3'd1,
    CLS_RSP  = 3'd2,
    CLS_WB   = 3'd3,
    CLS_LINK = 3'd4
  } tsy_cls_e;

  typedef enum logic [CQ_W-1:0] {
    CQ_REQ0 = 3'd0,
    CQ_REQ1 = 3'd1,
    CQ_REQ2 = 3'd2,
    CQ_PER  = 3'd3,
    CQ_RSP  = 3'd4,
    CQ_WB   = 3'd5
  } tsy_cq_e;

  typedef enum logic [0:0] {
    DQ_RSP = 1'b0,
    DQ_WB  = 1'b1
  } tsy_dq_e;

  typedef enum logic [3:0] {
    OP_GETS      = 4'h0,
    OP_GETM      = 4'h1,
    OP_PACT      = 4'h2,
    OP_PDEACT    = 4'h3,
    OP_TOKENS    = 4'h4,
    OP_LC_CREDIT = 4'h8,
    OP_LC_UP     = 4'h9
  } tsy_op_e;

  // Piggybacked credit returns for the reverse direction of one link
  typedef struct packed {
    logic [NUM_CQ-1:0][CRD_RTN_W-1:0]        hdr;
    logic [RXB_HDR_BANKS-1:0][CRD_RTN_W-1:0] bank;
    logic [NUM_DQ-1:0][CRD_RTN_W-1:0]        data;
  } tsy_crd_rtn_t;

  // Credit amounts moved in one cycle, or owed, per field
  localparam int unsigned CRD_CNT_W        = 9;

  typedef struct packed {
    logic [NUM_CQ-1:0][CRD_CNT_W-1:0]        hdr;
    logic [RXB_HDR_BANKS-1:0][CRD_CNT_W-1:0] bank;
    logic [NUM_DQ-1:0][CRD_CNT_W-1:0]        data;
  } tsy_crd_cnt_t;

  // Packet header, 16 bytes on the link
  typedef struct packed {
    logic [24:0]            rsvd;
    tsy_crd_rtn_t           crd;
    logic                   pwrite;
    logic [PSLOT_W-1:0]     pslot;
    logic                   poison;
    logic                   dirty;
    logic                   owner;
    logic [TOKEN_W-1:0]     tokens;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TAG_W-1:0]       tag;
    logic                   has_data;
    logic                   bank;
    logic                   bcast;
    logic [SOCKET_W-1:0]    dst;
    logic [SOCKET_W-1:0]    src;
    tsy_op_e                opcode;
    logic [LANE_W-1:0]      lane;
    tsy_cls_e               cls;
  } tsy_hdr_t;

  // Initial credits announced in a link-up packet, carried in the address field
  typedef struct packed {
    logic [5:0]                       data_shared;
    logic [NUM_DQ-1:0][3:0]           data_rsv;
    logic [7:0]                       hdr_shared;
    logic [NUM_CQ-1:0][3:0]           hdr_rsv;
  } tsy_crd_init_t;

  // Local injection and delivery ports of the router, one per class
  localparam int unsigned NUM_CLS = 4;

  // Packet with its line, as it moves between link-side units
  typedef struct packed {
    logic              end_error;
    logic [LINE_W-1:0] data;
    tsy_hdr_t          hdr;
  } tsy_pkt_t;

  // CXSCNTL for 512-bit flits and two packets a flit
  typedef struct packed {
    logic [3:0] end1_ptr;
    logic [3:0] end0_ptr;
    logic [1:0] end_error;
    logic [1:0] end_;
    logic [1:0] start1_ptr;
    logic [1:0] start0_ptr;
    logic [1:0] start;
  } tsy_cxs_cntl_t;

  // CXS link state, as seen from either side
  typedef enum logic [1:0] {
    CXS_STOP       = 2'd0,
    CXS_ACTIVATE   = 2'd1,
    CXS_RUN        = 2'd2,
    CXS_DEACTIVATE = 2'd3
  } tsy_cxs_state_e;

  // Control signals whose check bit each direction of a port tests on its own
  localparam int unsigned CXS_CTRL_CHECKS = 2;

  // Most link error events of one kind that one port reports in a cycle. Both
  // directions run their own control parity, sequence and time-out checks.
  localparam int unsigned LINK_CNTL_PARITY_MAX = 1;
  localparam int unsigned LINK_CTRL_PARITY_MAX = 2 * CXS_CTRL_CHECKS;
  localparam int unsigned LINK_HDR_PARITY_MAX  = MAX_PKT_PER_FLIT;
  localparam int unsigned LINK_DATA_PARITY_MAX = 1;
  localparam int unsigned LINK_END_ERROR_MAX   = MAX_PKT_PER_FLIT;
  localparam int unsigned LINK_SEQUENCE_MAX    = 2;
  localparam int unsigned LINK_TIMEOUT_MAX     = 2;
  localparam int unsigned LINK_ECC_CORR_MAX    = RXB_HDR_BANKS + 1;
  localparam int unsigned LINK_ECC_UNCORR_MAX  = RXB_HDR_BANKS;
  localparam int unsigned LINK_ECC_LINE_MAX    = 1;
  localparam int unsigned LINK_ERR_EVENTS_MAX  = LINK_CNTL_PARITY_MAX + LINK_CTRL_PARITY_MAX
      + LINK_HDR_PARITY_MAX + LINK_DATA_PARITY_MAX + LINK_END_ERROR_MAX + LINK_SEQUENCE_MAX
      + LINK_TIMEOUT_MAX + LINK_ECC_CORR_MAX + LINK_ECC_UNCORR_MAX + LINK_ECC_LINE_MAX;

  localparam int unsigned LINK_CNTL_PARITY_W = $clog2(LINK_CNTL_PARITY_MAX + 1);
  localparam int unsigned LINK_CTRL_PARITY_W = $clog2(LINK_CTRL_PARITY_MAX + 1);
  localparam int unsigned LINK_HDR_PARITY_W  = $clog2(LINK_HDR_PARITY_MAX + 1);
  localparam int unsigned LINK_DATA_PARITY_W = $clog2(LINK_DATA_PARITY_MAX + 1);
  localparam int unsigned LINK_END_ERROR_W   = $clog2(LINK_END_ERROR_MAX + 1);
  localparam int unsigned LINK_SEQUENCE_W    = $clog2(LINK_SEQUENCE_MAX + 1);
  localparam int unsigned LINK_TIMEOUT_W     = $clog2(LINK_TIMEOUT_MAX + 1);
  localparam int unsigned LINK_ECC_CORR_W    = $clog2(LINK_ECC_CORR_MAX + 1);
  localparam int unsigned LINK_ECC_UNCORR_W  = $clog2(LINK_ECC_UNCORR_MAX + 1);
  localparam int unsigned LINK_ECC_LINE_W    = $clog2(LINK_ECC_LINE_MAX + 1);

  // Link error events of one cycle, a count per kind
  typedef struct packed {
    logic [LINK_ECC_LINE_W-1:0]    ecc_line_uncorrected;
    logic [LINK_ECC_UNCORR_W-1:0]  ecc_uncorrected;
    logic [LINK_ECC_CORR_W-1:0]    ecc_corrected;
    logic [LINK_END_ERROR_W-1:0]   end_error;
    logic [LINK_HDR_PARITY_W-1:0]  hdr_parity;
    logic [LINK_DATA_PARITY_W-1:0] data_parity;
    logic [LINK_CNTL_PARITY_W-1:0] cntl_parity;
    logic [LINK_CTRL_PARITY_W-1:0] ctrl_parity;
    logic [LINK_SEQUENCE_W-1:0]    out_of_sequence;
    logic [LINK_TIMEOUT_W-1:0]     deact_timeout;
  } tsy_link_err_t;

  // Only the fields whose width can hold a count above their bound are compared
  function automatic logic link_err_bounded(tsy_link_err_t events);
    return (int'(events.ctrl_parity) <= LINK_CTRL_PARITY_MAX)
        && (int'(events.hdr_parity) <= LINK_HDR_PARITY_MAX)
        && (int'(events.end_error) <= LINK_END_ERROR_MAX)
        && (int'(events.out_of_sequence) <= LINK_SEQUENCE_MAX)
        && (int'(events.deact_timeout) <= LINK_TIMEOUT_MAX)
        && (int'(events.ecc_uncorrected) <= LINK_ECC_UNCORR_MAX);
  endfunction

  // ===========================================================================
  // Mesh channels
  // ===========================================================================

  localparam int unsigned NODE_ID_W  = 7;
  localparam int unsigned TXN_ID_W   = 8;
  localparam int unsigned MESH_CRD_W = 4;

  typedef enum logic [3:0] {
    MREQ_READ_SHARED  = 4'h0,
    MREQ_READ_UNIQUE  = 4'h1,
    MREQ_CLEAN_UNIQUE = 4'h2,
    MREQ_WRITE_BACK   = 4'h3,
    MREQ_EVICT        = 4'h4,
    MREQ_WRITE_LINE   = 4'h5
  } tsy_mreq_op_e;

  typedef enum logic [3:0] {
    MRSP_COMP      = 4'h0,
    MRSP_COMP_ACK  = 4'h1,
    MRSP_SNP_RESP  = 4'h2,
    MRSP_RETRY     = 4'h3,
    MRSP_WRITE_ACK = 4'h4,
    MRSP_ERROR     = 4'h5
  } tsy_mrsp_op_e;

  typedef enum logic [3:0] {
    MSNP_SHARED       = 4'h0,
    MSNP_UNIQUE       = 4'h1,
    MSNP_CLEAN_INV    = 4'h2,
    MSNP_HOME_SHARED  = 4'h8,
    MSNP_HOME_UNIQUE  = 4'h9
  } tsy_msnp_op_e;

  typedef enum logic [3:0] {
    MDAT_COMP_DATA     = 4'h0,
    MDAT_SNP_RESP_DATA = 4'h1,
    MDAT_WRITE_DATA    = 4'h2
  } tsy_mdat_op_e;

  // Cluster cache state granted or reported on the mesh
  typedef enum logic [2:0] {
    MST_I  = 3'd0,
    MST_SC = 3'd1,
    MST_SO = 3'd2,
    MST_UC = 3'd3,
    MST_UD = 3'd4
  } tsy_mstate_e;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    tsy_mreq_op_e           opcode;
    logic [TXN_ID_W-1:0]    txn;
    logic [NODE_ID_W-1:0]   tgt;
    logic [NODE_ID_W-1:0]   src;
  } tsy_mreq_t;

  typedef struct packed {
    logic                 dirty;
    tsy_mstate_e          state;
    tsy_mrsp_op_e         opcode;
    logic [TXN_ID_W-1:0]  txn;
    logic [NODE_ID_W-1:0] tgt;
    logic [NODE_ID_W-1:0] src;
  } tsy_mrsp_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    tsy_msnp_op_e           opcode;
    logic [TXN_ID_W-1:0]    txn;
    logic [NODE_ID_W-1:0]   tgt;
    logic [NODE_ID_W-1:0]   src;
  } tsy_msnp_t;

  typedef struct packed {
    logic [LINE_W-1:0]    data;
    logic                 poison;
    logic                 dirty;
    tsy_mstate_e          state;
    tsy_mdat_op_e         opcode;
    logic [TXN_ID_W-1:0]  txn;
    logic [NODE_ID_W-1:0] tgt;
    logic [NODE_ID_W-1:0] src;
  } tsy_mdat_t;

  // ===========================================================================
  // Address hashes shared by every socket
  // ===========================================================================

  // Plane of a line: XOR fold of the line address in two-bit groups
  function automatic logic [PLANE_W-1:0] plane_of(logic [LINE_ADDR_W-1:0] addr);
    logic [PLANE_W-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < LINE_ADDR_W / PLANE_W; i++) begin
      fold ^= addr[i*PLANE_W +: PLANE_W];
    end
    return fold;
  endfunction

  // Request lane: residue of six address bits modulo three, by base-4 digit sum
  function automatic logic [LANE_W-1:0] lane_of(logic [LINE_ADDR_W-1:0] addr);
    logic [5:0] value;
    logic [3:0] digit_sum;
    value     = addr[16:11] ^ addr[22:17];
    digit_sum = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]);
    unique case (digit_sum)
      4'd0, 4'd3, 4'd6, 4'd9: return 2'd0;
      4'd1, 4'd4, 4'd7:       return 2'd1;
      default:                return 2'd2;
    endcase
  endfunction

  // Credit queue of a stored packet
  function automatic tsy_cq_e cq_of(tsy_cls_e cls, logic [LANE_W-1:0] lane);
    unique case (cls)
      CLS_REQ: return tsy_cq_e'(lane);
      CLS_PER: return CQ_PER;
      CLS_RSP: return CQ_RSP;
      default: return CQ_WB;
    endcase
  endfunction

  // Odd parity of each byte
  function automatic logic [FLIT_BYTES-1:0] odd_byte_parity(logic [FLIT_W-1:0] data);
    logic [FLIT_BYTES-1:0] check;
    for (int unsigned i = 0; i < FLIT_BYTES; i++) begin
      check[i] = ~^data[i*8 +: 8];
    end
    return check;
  endfunction

endpackage
