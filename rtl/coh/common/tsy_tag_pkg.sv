// =============================================================================
// tsy_tag_pkg.sv : bank pipeline operations, statuses and agents
// =============================================================================

package tsy_tag_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Operations and results
  // ===========================================================================

  // Requester tag returned with every response
  localparam int unsigned TAG_ID_W = 8;

  typedef enum logic [1:0] {
    TOP_LOOKUP  = 2'd0,
    TOP_ACQUIRE = 2'd1,
    TOP_WRITE   = 2'd2,
    TOP_RELEASE = 2'd3
  } tsy_tag_op_e;

  typedef enum logic [3:0] {
    TRS_OK        = 4'd0,
    TRS_MISS      = 4'd1,
    TRS_ACQUIRED  = 4'd2,
    TRS_ALLOCATED = 4'd3,
    TRS_BUSY      = 4'd4,
    TRS_SET_FULL  = 4'd5,
    TRS_SET_BUSY  = 4'd6,
    TRS_NOT_BOUND = 4'd7,
    TRS_FREED     = 4'd8,
    TRS_POISON    = 4'd9
  } tsy_tag_status_e;

  // ===========================================================================
  // Stored way header
  // ===========================================================================

  // The home filter never uses the pending state
  typedef enum logic [1:0] {
    TST_INVALID = 2'd0,
    TST_PENDING = 2'd1,
    TST_VALID   = 2'd2,
    TST_FENCED  = 2'd3
  } tsy_tag_state_e;

  // A port agent is a requester port bound for a short read-modify-write
  typedef enum logic [1:0] {
    AGK_NONE    = 2'd0,
    AGK_TRACKER = 2'd1,
    AGK_ENGINE  = 2'd2,
    AGK_PORT    = 2'd3
  } tsy_agent_kind_e;

  typedef struct packed {
    tsy_agent_kind_e        kind;
    logic [AGENT_IDX_W-1:0] index;
  } tsy_agent_t;

  // ===========================================================================
  // Error events
  // ===========================================================================

  localparam int unsigned TAG_ERR_CODE_W = 5;
  localparam logic [TAG_ERR_CODE_W-1:0] ERR_CODE_TAG_CORRECTED = 5'h0B;

  localparam int unsigned TAG_SET_W = 11;
  localparam int unsigned TAG_WAY_W = 4;
  localparam int unsigned TAG_BANK_W = 4;

  // One event a cycle; extra counts the events of other banks in that cycle
  typedef struct packed {
    logic                      valid;
    logic [TAG_ERR_CODE_W-1:0] code;
    logic [TAG_SET_W-1:0]      set;
    logic [TAG_WAY_W-1:0]      way;
    logic [TAG_BANK_W-1:0]     bank;
    logic [LINE_ADDR_W-1:0]    addr;
    logic [TAG_BANK_W-1:0]     extra;
  } tsy_tag_err_t;

endpackage
