// =============================================================================
// tsy_trk_home_pkg.sv : home-snoop tracker entry types
// =============================================================================

package tsy_trk_home_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned HOME_ENTRIES = TRK_SNOOP_RSV;
  localparam int unsigned HOME_IDX_W = $clog2(HOME_ENTRIES);

  // Cycles an entry waits before it acquires a busy or full line again
  localparam int unsigned HOME_BACKOFF = 16;

  // Depth of every intake and output queue
  localparam int unsigned HOME_QUEUE_DEPTH = 2;

  // Cycles between lookups of a line given up to another socket, and between
  // marked checks. Both are backstops: the deactivation that ends the wait
  // sends its forwarding action to the agent bound in the filter, which a
  // yielded or marked entry no longer is.
  localparam int unsigned HOME_POLL = 32;
  localparam int unsigned HOME_POLL_W = $clog2(HOME_POLL);

  // Cycles from a release answer to the done pulse
  localparam int unsigned HOME_DONE_DELAY = 8;

  // Failed broadcasts counted up to the escalation
  localparam int unsigned HOME_ATTEMPT_W = $clog2(ATTEMPTS_PERSIST + 1);

  // Table results come back three cycles after acceptance, so four in
  // flight is enough for one request a cycle
  localparam int unsigned HOME_TABLE_DEPTH = 4;

  // Victims of full home filter sets waiting for a home entry
  localparam int unsigned HOME_VICTIMS = 4;
  localparam int unsigned HOME_VICTIM_IDX_W = $clog2(HOME_VICTIMS);

  // Home entries that recalls may hold at once, and the persistent slots
  // that they may take beside the recall slot. Two of the four slots stay
  // free for escalations and retried home snoops.
  localparam int unsigned HOME_RECALLS = 6;
  localparam int unsigned HOME_RECALL_PSLOTS = 2;

  // Entries a recall leaves free for snoops and tokens. Finished recalls
  // keep their entries through slow home writes, so without a reserve they
  // could hold every entry.
  localparam int unsigned HOME_SPARE = 4;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // Unbound holds an entry that has answers to send, or tokens waiting for
  // the way, while it is not bound to the line
  typedef enum logic [2:0] {
    HS_FREE     = 3'd0,
    HS_ACQUIRE  = 3'd1,
    HS_ACQ_WAIT = 3'd2,
    HS_ACTIVE   = 3'd3,
    HS_RELEASE  = 3'd4,
    HS_REL_WAIT = 3'd5,
    HS_UNBOUND  = 3'd6
  } tsy_trk_home_state_e;

  // Persistent request of an entry
  typedef enum logic [2:0] {
    PP_NONE       = 3'd0,
    PP_QUERY      = 3'd1,
    PP_QUERY_WAIT = 3'd2,
    PP_MARKED     = 3'd3,
    PP_ACT        = 3'd4,
    PP_ACT_WAIT   = 3'd5,
    PP_HELD       = 3'd6,
    PP_DEACT      = 3'd7
  } tsy_trk_home_phase_e;

  // What the last snoop of the line asked for
  typedef enum logic [1:0] {
    NEED_NONE   = 2'd0,
    NEED_SHARED = 2'd1,
    NEED_UNIQUE = 2'd2
  } tsy_trk_home_need_e;

  typedef enum logic [2:0] {
    ANS_RETRY  = 3'd0,
    ANS_SHARED = 3'd1,
    ANS_UNIQUE = 3'd2,
    ANS_DATA   = 3'd3,
    ANS_POISON = 3'd4
  } tsy_trk_home_answer_e;

  // ===========================================================================
  // Tokens handed to an entry
  // ===========================================================================

  typedef struct packed {
    logic [TOKEN_W-1:0] count;
    logic               owner;
    logic               dirty;
    logic               poison;
    logic               has_data;
  } tsy_trk_home_grant_t;

  // Line buffer read for a data answer or a home write
  typedef struct packed {
    logic                   write;
    logic                   zero;
    logic                   poison;
    logic [HOME_IDX_W-1:0]  entry;
    logic [TXN_ID_W-1:0]    txn;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_trk_home_read_t;

  // Broadcast waiting for the router
  typedef struct packed {
    logic                   write;
    logic [HOME_IDX_W-1:0]  entry;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_trk_home_bcast_t;

  // Lookup or marked check waiting for the table
  typedef struct packed {
    logic [HOME_IDX_W-1:0]  entry;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_trk_home_ask_t;

  // Activation waiting for a slot
  typedef struct packed {
    logic [HOME_IDX_W-1:0]  entry;
    logic                   write;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_trk_home_pact_t;

  // A snoop answer is an answer with data when it carries the line
  function automatic logic answer_has_data(tsy_trk_home_answer_e kind);
    return (kind == ANS_DATA) || (kind == ANS_POISON);
  endfunction

endpackage
