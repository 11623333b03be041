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

  typedef enum logic [2:0] {
    TOP_LOOKUP  = 3'd0,
    TOP_ACQUIRE = 3'd1,
    TOP_WRITE   = 3'd2,
    TOP_RELEASE = 3'd3,
    TOP_FILL    = 3'd4,
    TOP_RETURN  = 3'd5
  } tsy_tag_op_e;

  typedef enum logic [3:0] {
    TRS_OK           = 4'd0,
    TRS_MISS         = 4'd1,
    TRS_ACQUIRED     = 4'd2,
    TRS_ALLOCATED    = 4'd3,
    TRS_BUSY         = 4'd4,
    TRS_SET_FULL     = 4'd5,
    TRS_SET_BUSY     = 4'd6,
    TRS_NOT_BOUND    = 4'd7,
    TRS_FREED        = 4'd8,
    TRS_POISON       = 4'd9,
    TRS_ALLOC_VICTIM = 4'd10,
    TRS_ALLOC_OVER   = 4'd11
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

  // A pending or valid way holds a line
  function automatic logic tag_live(tsy_tag_state_e state);
    return (state == TST_PENDING) || (state == TST_VALID);
  endfunction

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

  // ===========================================================================
  // Bank and set of a line
  // ===========================================================================

  // Index widths of an array of lines, ways and banks, all powers of two
  function automatic int unsigned tag_bank_w(int unsigned banks);
    return (banks > 1) ? $clog2(banks) : 1;
  endfunction

  function automatic int unsigned tag_set_w(int unsigned lines, int unsigned ways,
                                            int unsigned banks);
    return $clog2(lines) - $clog2(ways) - $clog2(banks);
  endfunction

  // The low address bits XORed with the low tag bits, so strided lines
  // spread over the banks. Callers pass constant widths.
  function automatic logic [TAG_BANK_W-1:0] tag_bank(logic [LINE_ADDR_W-1:0] addr,
                                                     int unsigned bank_w, int unsigned set_w);
    logic [LINE_ADDR_W-1:0] folded;
    logic [LINE_ADDR_W-1:0] mask;
    folded = addr ^ (addr >> (bank_w + set_w));
    mask   = (LINE_ADDR_W'(1) << bank_w) - 1'b1;
    return TAG_BANK_W'(folded & mask);
  endfunction

  // A way freed by a bank of the home filter, one a cycle per bank
  typedef struct packed {
    logic                  valid;
    logic [TAG_BANK_W-1:0] bank;
    logic [TAG_SET_W-1:0]  set;
  } tsy_tag_freed_t;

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
