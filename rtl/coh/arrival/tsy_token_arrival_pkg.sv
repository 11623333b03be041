// =============================================================================
// tsy_token_arrival_pkg.sv : token arrival sizes and queue records
// =============================================================================

package tsy_token_arrival_pkg;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_mesh_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Held packets, each with its line in the slot store
  localparam int unsigned ARR_SLOTS = 32;
  localparam int unsigned ARR_SLOT_W = 5;

  // Slot or write buffer carried in a requester id
  localparam int unsigned ARR_INDEX_W = TAG_ID_W - 3;

  // Tag operations whose answers the unit can always take
  localparam int unsigned ARR_LOOKUP_CREDITS = 16;
  localparam int unsigned ARR_ACQ_CREDITS = 16;
  localparam int unsigned ARR_CREDIT_W = 5;

  // Queue depths
  localparam int unsigned ARR_ISSUE_DEPTH = 4;
  localparam int unsigned ARR_OUT_DEPTH = 4;
  localparam int unsigned ARR_RETRY_DEPTH = ARR_SLOTS + FILTER_WBUFS;

  // Cycles between two attempts on a way that another agent holds
  localparam int unsigned ARR_RETRY_DELAY = 16;
  localparam int unsigned ARR_STAMP_W = 6;

  // Persistent table lookup latency, and kicks that may wait for the engine
  localparam int unsigned ARR_TABLE_LATENCY = 3;
  localparam int unsigned ARR_KICK_DEPTH = 2;

  // ===========================================================================
  // Requester ids
  // ===========================================================================

  typedef enum logic [2:0] {
    ID_SINK_ACQUIRE  = 3'd0,
    ID_SINK_RELEASE  = 3'd1,
    ID_CLEAR_ACQUIRE = 3'd2,
    ID_CLEAR_RELEASE = 3'd3,
    ID_SINK_RETURN   = 3'd4
  } tsy_arr_id_kind_e;

  // Sink operations carry a slot, write-pending clears a write buffer
  typedef struct packed {
    tsy_arr_id_kind_e       kind;
    logic [ARR_INDEX_W-1:0] index;
  } tsy_arr_id_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Header fields of a held packet kept in flops
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    logic [TOKEN_W-1:0]     tokens;
    logic                   owner;
    logic                   dirty;
  } tsy_arr_meta_t;

  // Packet ready to leave towards a tracker entry or the home socket
  typedef struct packed {
    logic                  tracker;
    logic [TRK_IDX_W-1:0]  entry;
    logic [ARR_SLOT_W-1:0] slot;
  } tsy_arr_deliver_t;

  typedef struct packed {
    tsy_arr_id_t            id;
    logic [LINE_ADDR_W-1:0] addr;
    tsy_hf_fields_t         fields;
  } tsy_arr_release_t;

  // A return that would pass eight tokens is tried again as an acquire
  typedef struct packed {
    logic                   clear;
    logic                   acquire;
    logic [ARR_INDEX_W-1:0] index;
    logic [ARR_STAMP_W-1:0] stamp;
  } tsy_arr_retry_t;

  // Line waiting for a write buffer, from the sink or a home-snoop tracker
  typedef struct packed {
    logic                  home;
    logic [TRK_IDX_W-1:0]  entry;
    logic [ARR_SLOT_W-1:0] slot;
  } tsy_arr_write_t;

  // Slot read into the write data of a write buffer
  typedef struct packed {
    logic [FILTER_WBUF_W-1:0] wbuf;
    logic [ARR_SLOT_W-1:0]    slot;
  } tsy_arr_fill_t;

  // Active entry of another socket found for a local line
  typedef struct packed {
    logic [SOCKET_W-1:0] socket;
    logic [PSLOT_W-1:0]  slot;
    logic                write;
  } tsy_arr_kick_t;

  typedef enum logic [1:0] {
    DEST_TRACKER = 2'd0,
    DEST_HOME    = 2'd1,
    DEST_FILTER  = 2'd2
  } tsy_arr_dest_e;

  localparam int unsigned ARR_NUM_DEST = 3;

endpackage
