// =============================================================================
// tsy_trk_miss_pkg.sv : local-miss tracker states and events
// =============================================================================

package tsy_trk_miss_pkg;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_coh_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Write-back and evict slots on the copies port
  localparam int unsigned COPY_SLOTS = 16;
  localparam int unsigned COPY_IDX_W = 4;

  // Snoop ids of the copies slots sit above every tracker entry
  localparam int unsigned COPY_SNOOP_BASE = TRK_ENTRIES;

  // Capacity evictions share the copies port, with tag ids and snoop ids
  // above those of the copies slots
  localparam int unsigned EVICT_SLOTS = TC_EVICT_AGENTS;
  localparam int unsigned EVICT_IDX_W = 5;
  localparam int unsigned EVICT_TAG_BASE = COPY_SLOTS;
  localparam int unsigned EVICT_SNOOP_BASE = COPY_SNOOP_BASE + COPY_SLOTS;

  // Backstop before an acquire is tried again after a way bound to an agent
  // whose end this unit does not see, or a set with every way bound
  localparam int unsigned RETRY_WAIT = 32;

  // Write data that matches no write-back is held this long, then dropped
  localparam int unsigned WB_DATA_HOLD = 64;

  localparam int unsigned ATTEMPT_W = 2;

  // Lookup period of an entry that gave its line back, and of a marked wait.
  // The persistent table sends no event when another socket's entry ends.
  localparam int unsigned POLL_WAIT = 32;
  localparam int unsigned POLL_W = 6;

  // Persistent requests of the miss path, at most one a line
  localparam int unsigned RSV_COUNT = PT_SLOTS;
  localparam int unsigned RSV_IDX_W = $clog2(RSV_COUNT);

  // Table answers in flight on each stream
  localparam int unsigned TABLE_INFLIGHT = 8;

  // ===========================================================================
  // Entry phases
  // ===========================================================================

  typedef enum logic [3:0] {
    MPH_FREE        = 4'd0,
    MPH_ACQ_REQ     = 4'd1,
    MPH_ACQ_WAIT    = 4'd2,
    MPH_RETRY       = 4'd3,
    MPH_QUEUED      = 4'd4,
    MPH_ACTIVE      = 4'd5,
    MPH_GRANT       = 4'd6,
    MPH_ACK_WAIT    = 4'd7,
    MPH_REL_REQ     = 4'd8,
    MPH_REL_WAIT    = 4'd9,
    MPH_REFUSE      = 4'd10,
    MPH_YIELD_WB    = 4'd11,
    MPH_YIELD_REL   = 4'd12,
    MPH_YIELD_WAIT  = 4'd13,
    MPH_PARKED      = 4'd14,
    MPH_YIELD_SNOOP = 4'd15
  } tsy_trk_phase_e;

  // Escalation of an entry to a persistent request
  typedef enum logic [2:0] {
    ESC_NONE   = 3'd0,
    ESC_QUERY  = 3'd1,
    ESC_WAIT   = 3'd2,
    ESC_MARKED = 3'd3,
    ESC_OWNER  = 3'd4,
    ESC_RIDER  = 3'd5
  } tsy_trk_esc_e;

  // Reservation of a persistent request, from the marked check to OP_PDEACT
  typedef enum logic [2:0] {
    RSV_FREE      = 3'd0,
    RSV_HELD      = 3'd1,
    RSV_PACT      = 3'd2,
    RSV_PACT_OUT  = 3'd3,
    RSV_ACTIVE    = 3'd4,
    RSV_DEACT     = 3'd5,
    RSV_DEACT_OUT = 3'd6
  } tsy_trk_rsv_e;

  // Cluster request kinds served by an entry
  typedef enum logic [1:0] {
    MRK_SHARED = 2'd0,
    MRK_UNIQUE = 2'd1,
    MRK_CLEAN  = 2'd2
  } tsy_trk_kind_e;

  // Acquire outcome, decided from the tag response
  typedef enum logic [2:0] {
    ACQ_BOUND    = 3'd0,
    ACQ_ENGINE   = 3'd2,
    ACQ_WAIT     = 3'd3,
    ACQ_REFUSE   = 3'd4,
    ACQ_FULL     = 3'd5,
    ACQ_EVICTING = 3'd6,
    ACQ_SET_BUSY = 3'd7
  } tsy_trk_acq_e;

  // ===========================================================================
  // Copies slot phases
  // ===========================================================================

  typedef enum logic [3:0] {
    CPH_FREE      = 4'd0,
    CPH_ACQ_REQ   = 4'd1,
    CPH_ACQ_WAIT  = 4'd2,
    CPH_RETRY     = 4'd3,
    CPH_DATA_WAIT = 4'd4,
    CPH_DECIDE    = 4'd5,
    CPH_HANDOFF   = 4'd6,
    CPH_SNOOP_REQ = 4'd7,
    CPH_SNOOP     = 4'd8,
    CPH_INJECT    = 4'd9,
    CPH_REL_REQ   = 4'd10,
    CPH_REL_WAIT  = 4'd11,
    CPH_RSP       = 4'd12,
    CPH_DRAIN     = 4'd13
  } tsy_trk_copy_phase_e;

  // ===========================================================================
  // Capacity eviction phases
  // ===========================================================================

  typedef enum logic [3:0] {
    EPH_FREE      = 4'd0,
    EPH_ACQ_REQ   = 4'd1,
    EPH_ACQ_WAIT  = 4'd2,
    EPH_SNOOP_REQ = 4'd3,
    EPH_SNOOP     = 4'd4,
    EPH_DECIDE    = 4'd5,
    EPH_SEND_PEER = 4'd6,
    EPH_SEND_HOME = 4'd7,
    EPH_REL_REQ   = 4'd8,
    EPH_REL_WAIT  = 4'd9,
    EPH_WAKE      = 4'd10
  } tsy_trk_evict_phase_e;

  function automatic logic evict_agent(tsy_agent_t agent);
    return (agent.kind == AGK_PORT) && (32'(agent.index) >= TC_EVICT_AGENT_BASE)
           && (32'(agent.index) < TC_EVICT_AGENT_BASE + EVICT_SLOTS);
  endfunction

  // ===========================================================================
  // Events and requests
  // ===========================================================================

  // Tokens handed to an entry
  typedef struct packed {
    logic [TOKEN_W-1:0] tokens;
    logic               owner;
    logic               dirty;
    logic               poison;
    logic               has_data;
  } tsy_trk_token_ev_t;

  // Copy that left a line bound to an entry, with its written data
  typedef struct packed {
    logic [CLUSTER_W-1:0] cluster;
    logic                 has_data;
    logic                 dirty;
    logic                 poison;
  } tsy_trk_leave_ev_t;

  // Handoff of a write-back or evict from the copies slots to an entry
  typedef struct packed {
    logic [TRK_MISS_IDX_W-1:0] entry;
    logic [LINE_ADDR_W-1:0]    addr;
    tsy_trk_leave_ev_t         leave;
    logic [LINE_W-1:0]         data;
  } tsy_trk_handoff_t;

  // Active entry of a line, as the table answered
  typedef struct packed {
    logic                active;
    logic                other;
    logic [SOCKET_W-1:0] socket;
    logic [PSLOT_W-1:0]  slot;
    logic                write;
  } tsy_trk_lookup_ev_t;

  // Marked check, with the reservation found or taken when it was sent
  typedef struct packed {
    logic                 marked;
    logic                 owner;
    logic                 rider;
    logic [RSV_IDX_W-1:0] rsv;
  } tsy_trk_query_ev_t;

  // Grant of an entry to its cluster, or its owner token sent home. A fenced
  // grant carries a line of zeros with poison set.
  typedef struct packed {
    logic                 writeback;
    logic                 with_data;
    logic                 fenced;
    logic [CLUSTER_W-1:0] cluster;
    logic [TXN_ID_W-1:0]  txn;
    tsy_mstate_e          state;
    logic                 dirty;
    logic                 poison;
  } tsy_trk_grant_t;

  // ===========================================================================
  // Round-robin pick groups
  // ===========================================================================

  localparam int unsigned PICK_GROUP = 16;
  localparam int unsigned PICK_LOCAL_W = $clog2(PICK_GROUP);

  typedef logic [PICK_GROUP-1:0] pick_vec_t;
  typedef logic [PICK_LOCAL_W-1:0] pick_idx_t;

  function automatic pick_vec_t pick_lowest(pick_vec_t vec);
    pick_lowest = vec & ~(vec - 1'b1);
  endfunction

  // First set bit at or above the start mask, wrapping round
  function automatic pick_vec_t pick_first_from(pick_vec_t vec, pick_vec_t start);
    pick_first_from = ((vec & start) != '0) ? pick_lowest(vec & start) : pick_lowest(vec);
  endfunction

  // Entries above a one-hot, empty for the last one
  function automatic pick_vec_t pick_above(pick_vec_t onehot);
    pick_above = ~((onehot << 1) - 1'b1);
  endfunction

  function automatic pick_idx_t pick_encode(pick_vec_t onehot);
    pick_encode = '0;
    for (int unsigned i = 0; i < PICK_GROUP; i++) begin
      pick_encode |= {PICK_LOCAL_W{onehot[i]}} & PICK_LOCAL_W'(i);
    end
  endfunction

endpackage
