// =============================================================================
// tsy_ctrl_pkg.sv : register map, fields and error events
// =============================================================================

package tsy_ctrl_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // APB and register sizes
  // ===========================================================================

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  localparam int unsigned CNT_W = 32;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_CODE_W = 5;
  localparam int unsigned WAY_LIMIT_W = 5;
  localparam int unsigned HOME_LSB_W = 6;
  localparam int unsigned CFG_BYTE_W = 8;
  localparam int unsigned SET_W = 11;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned ADDR_LO_W = 32;
  localparam int unsigned NUM_RECORDS = 2;
  localparam int unsigned LINK_STRIDE = 'h10;

  // Counters: flits, bytes and stalls of each port, then the coherence counters
  localparam int unsigned PORT_COUNTERS = 3;
  localparam int unsigned NUM_COUNTERS = PORT_COUNTERS * NUM_PORTS + 3;
  localparam int unsigned CNT_FLITS = 0;
  localparam int unsigned CNT_BYTES = 1;
  localparam int unsigned CNT_STALLS = 2;
  localparam int unsigned CNT_RETRIES = PORT_COUNTERS * NUM_PORTS;
  localparam int unsigned CNT_ESCALATIONS = CNT_RETRIES + 1;
  localparam int unsigned CNT_RECALLS = CNT_RETRIES + 2;
  localparam int unsigned STAT_BYTES_W = 7;

  // Error sources beside the links, in capture order
  localparam int unsigned COH_ERR_SOURCES = 5;

  typedef enum int unsigned {
    COH_ERR_TRACKER = 0,
    COH_ERR_TCACHE  = 1,
    COH_ERR_ENGINE  = 2,
    COH_ERR_HFILTER = 3,
    COH_ERR_MESH    = 4
  } tsy_coh_err_src_e;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_MESH_NODE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_DOMAIN_CTL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DOMAIN_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_REQ_TIMEOUT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_TC_WAY_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_DEACT_TIMEOUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CTL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ERR0_STATUS = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ERR1_STATUS = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FLITS = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BYTES = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STALLS = 12'h308;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RETRIES = 12'h340;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ESCALATIONS = 12'h344;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RECALLS = 12'h348;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CTL = 12'h34C;

  // Registers of one error record, offset from its status register
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ERR_INFO = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ERR_ADDR_LO = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ERR_ADDR_HI = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ERR_COUNT = 12'h010;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [15:0] ID_PART = 16'h5343;
  localparam logic [7:0] ID_MAJOR = 8'h01;
  localparam logic [7:0] ID_MINOR = 8'h00;
  localparam logic [NODE_ID_W-1:0] HOME_NODE_RST = 7'h10;
  localparam logic [NODE_ID_W-1:0] BRIDGE_NODE_RST = 7'h20;
  localparam logic [HOME_LSB_W-1:0] HOME_LSB_RST = 6'd49;
  localparam logic [CFG_BYTE_W-1:0] CRD_IDLE_RST = 8'd32;
  localparam logic [CFG_BYTE_W-1:0] REQ_STARVE_RST = 8'd16;
  localparam logic [DEACT_TIMEOUT_W-1:0] DEACT_TIMEOUT_RST = 16'd4096;
  localparam logic [WAY_LIMIT_W-1:0] WAY_LIMIT_MIN = 5'd1;
  localparam logic [WAY_LIMIT_W-1:0] WAY_LIMIT_MAX = 5'(TC_WAYS);

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  typedef struct packed {
    logic [2:0]          rsvd3;
    logic [4:0]          hf_lines_log2;
    logic [2:0]          rsvd2;
    logic [4:0]          tc_lines_log2;
    logic [9:0]          rsvd1;
    logic [PLANE_W-1:0]  plane;
    logic                rsvd0;
    logic [SOCKET_W-1:0] socket;
  } tsy_ctrl_config_t;

  typedef struct packed {
    logic [9:0]            rsvd2;
    logic [HOME_LSB_W-1:0] home_lsb;
    logic                  rsvd1;
    logic [NODE_ID_W-1:0]  bridge_node;
    logic                  rsvd0;
    logic [NODE_ID_W-1:0]  home_node;
  } tsy_ctrl_mesh_node_t;

  typedef struct packed {
    logic [CFG_BYTE_W-1:0] req_starve;
    logic [CFG_BYTE_W-1:0] crd_idle;
  } tsy_ctrl_link_cfg_t;

  typedef struct packed {
    logic deact_hint;
    logic link_up;
    logic link_req;
    logic link_en;
  } tsy_ctrl_link_ctl_t;

  typedef struct packed {
    logic           rx_empty;
    logic           peer_deact_hint;
    tsy_cxs_state_e rx_state;
    tsy_cxs_state_e tx_state;
    logic [1:0]     rsvd;
    logic           link_down;
    logic           link_ack;
  } tsy_ctrl_link_status_t;

  typedef struct packed {
    logic [18:0]           rsvd1;
    logic [ERR_CODE_W-1:0] code;
    logic [4:0]            rsvd0;
    logic                  fatal;
    logic                  overflow;
    logic                  valid;
  } tsy_ctrl_err_status_t;

  typedef struct packed {
    logic [7:0]        rsvd2;
    logic [BANK_W-1:0] bank;
    logic              rsvd1;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [1:0]        rsvd0;
    logic [PORT_W-1:0] port;
  } tsy_ctrl_err_info_t;

  // ===========================================================================
  // Error events
  // ===========================================================================

  typedef enum logic [ERR_CODE_W-1:0] {
    ERR_CNTL_PARITY     = 5'h01,
    ERR_CTRL_PARITY     = 5'h02,
    ERR_HDR_PARITY      = 5'h03,
    ERR_DATA_PARITY     = 5'h04,
    ERR_END_ERROR       = 5'h05,
    ERR_SEQUENCE        = 5'h06,
    ERR_DEACT_TIMEOUT   = 5'h07,
    ERR_RXB_CORR        = 5'h08,
    ERR_RXB_HDR_UNCORR  = 5'h09,
    ERR_RXB_LINE_UNCORR = 5'h0A,
    ERR_ARRAY_CORR      = 5'h0B,
    ERR_TC_UNCORR       = 5'h0C,
    ERR_HF_UNCORR       = 5'h0D,
    ERR_TOKENS          = 5'h10,
    ERR_BAD_REQUEST     = 5'h11,
    ERR_NOT_JOINED      = 5'h12
  } tsy_ctrl_err_code_e;

  // Error reported by a coherence unit or the mesh interface, valid for one
  // cycle, with the number of further events of the same source in that cycle
  typedef struct packed {
    logic                   valid;
    logic [ERR_CODE_W-1:0]  code;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic [BANK_W-1:0]      bank;
    logic [LINE_ADDR_W-1:0] addr;
    logic [BANK_W-1:0]      extra;
  } tsy_coh_err_t;

  // Details captured by a record
  typedef struct packed {
    logic [ERR_CODE_W-1:0]  code;
    logic                   fatal;
    logic [PORT_W-1:0]      port;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic [BANK_W-1:0]      bank;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_ctrl_err_detail_t;

  // Link error counts in capture priority order, lowest code first
  localparam int unsigned LINK_ERR_KINDS = 10;
  localparam int unsigned LINK_ERR_CNT_W = LINK_CTRL_PARITY_W;

  function automatic logic [LINK_ERR_KINDS-1:0][ERR_CODE_W-1:0] link_err_codes();
    logic [LINK_ERR_KINDS-1:0][ERR_CODE_W-1:0] codes;
    codes[0] = ERR_CNTL_PARITY;
    codes[1] = ERR_CTRL_PARITY;
    codes[2] = ERR_HDR_PARITY;
    codes[3] = ERR_DATA_PARITY;
    codes[4] = ERR_END_ERROR;
    codes[5] = ERR_SEQUENCE;
    codes[6] = ERR_DEACT_TIMEOUT;
    codes[7] = ERR_RXB_CORR;
    codes[8] = ERR_RXB_HDR_UNCORR;
    codes[9] = ERR_RXB_LINE_UNCORR;
    return codes;
  endfunction

  function automatic logic [LINK_ERR_KINDS-1:0][LINK_ERR_CNT_W-1:0] link_err_counts(
      tsy_link_err_t err);
    logic [LINK_ERR_KINDS-1:0][LINK_ERR_CNT_W-1:0] counts;
    counts[0] = LINK_ERR_CNT_W'(err.cntl_parity);
    counts[1] = LINK_ERR_CNT_W'(err.ctrl_parity);
    counts[2] = LINK_ERR_CNT_W'(err.hdr_parity);
    counts[3] = LINK_ERR_CNT_W'(err.data_parity);
    counts[4] = LINK_ERR_CNT_W'(err.end_error);
    counts[5] = LINK_ERR_CNT_W'(err.out_of_sequence);
    counts[6] = LINK_ERR_CNT_W'(err.deact_timeout);
    counts[7] = LINK_ERR_CNT_W'(err.ecc_corrected);
    counts[8] = LINK_ERR_CNT_W'(err.ecc_uncorrected);
    counts[9] = LINK_ERR_CNT_W'(err.ecc_line_uncorrected);
    return counts;
  endfunction

  function automatic logic err_is_corrected(logic [ERR_CODE_W-1:0] code);
    return (code == ERR_RXB_CORR) || (code == ERR_ARRAY_CORR);
  endfunction

  function automatic logic err_is_fatal(logic [ERR_CODE_W-1:0] code);
    unique case (code)
      ERR_CNTL_PARITY, ERR_CTRL_PARITY, ERR_HDR_PARITY, ERR_END_ERROR, ERR_SEQUENCE,
      ERR_DEACT_TIMEOUT, ERR_RXB_HDR_UNCORR, ERR_TC_UNCORR, ERR_HF_UNCORR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Write helpers
  // ===========================================================================

  function automatic logic [APB_DATA_W-1:0] strobe_merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] data, logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int unsigned i = 0; i < APB_STRB_W; i++) begin
      merged[i*8+:8] = strobe[i] ? data[i*8+:8] : old_value[i*8+:8];
    end
    return merged;
  endfunction

endpackage
