// =============================================================================
// tsy_ptable_pkg.sv : persistent-request table types
// =============================================================================

package tsy_ptable_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Table geometry
  // ===========================================================================

  // One bit per entry, socket major, lowest socket and slot at index zero
  typedef logic [NUM_SOCKETS-1:0][PT_ENTRIES-1:0] tsy_ptable_vec_t;

  typedef logic [NUM_SOCKETS-1:0][PT_ENTRIES-1:0][LINE_ADDR_W-1:0] tsy_ptable_addr_t;

  localparam int unsigned PT_TABLE_ENTRIES = NUM_SOCKETS * PT_ENTRIES;

  // Update sources, in arbiter order
  localparam int unsigned PT_NUM_SOURCES = 3;
  localparam int unsigned PT_SRC_PERSIST = 0;
  localparam int unsigned PT_SRC_MISS = 1;
  localparam int unsigned PT_SRC_RECALL = 2;

  // Lookup ports, one for each engine request sink, token arrival and the
  // request tracker
  localparam int unsigned PT_LOOKUPS = 8;

  // ===========================================================================
  // Messages and results
  // ===========================================================================

  // Activate or deactivate of one entry, or a re-send of the active entry of
  // its line, as it moves down the update pipeline
  typedef struct packed {
    logic                   deactivate;
    logic                   broadcast;
    logic                   resend;
    logic [SOCKET_W-1:0]    socket;
    logic [PSLOT_W-1:0]     slot;
    logic                   write;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_ptable_update_t;

  // Own broadcast waiting for the router
  typedef struct packed {
    logic                   deactivate;
    logic [PSLOT_W-1:0]     slot;
    logic                   write;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_ptable_bcast_t;

  // Forwarding action: the new active entry of a line, or none
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    logic                   active;
    logic [SOCKET_W-1:0]    socket;
    logic [PSLOT_W-1:0]     slot;
    logic                   write;
  } tsy_ptable_action_t;

endpackage
