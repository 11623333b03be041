// =============================================================================
// tsy_coh_pkg.sv : streams between the coherence units
// =============================================================================

package tsy_coh_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Tracker entries
  // ===========================================================================

  // Local misses take the low entries and home snoops the reserve above them
  localparam int unsigned TRK_MISS_ENTRIES = TRK_ENTRIES - TRK_SNOOP_RSV;
  localparam int unsigned TRK_HOME_BASE = TRK_MISS_ENTRIES;
  localparam int unsigned TRK_MISS_IDX_W = $clog2(TRK_MISS_ENTRIES);
  localparam int unsigned TRK_HOME_IDX_W = $clog2(TRK_SNOOP_RSV);

  // ===========================================================================
  // Requester ports of the tag arrays
  // ===========================================================================

  // Token cache: the three intake lanes first, so lookups of incoming
  // requests win the fixed priority of the bank issue stage
  localparam int unsigned TC_PORT_INTAKE0 = 0;
  localparam int unsigned TC_PORT_ARRIVAL = 3;
  localparam int unsigned TC_PORT_MISS = 4;
  localparam int unsigned TC_PORT_COPIES = 5;
  localparam int unsigned TC_PORT_ENGINE = 6;
  localparam int unsigned TC_PORT_FORWARD = 7;

  // Home filter
  localparam int unsigned HF_PORT_INTAKE = 0;
  localparam int unsigned HF_PORT_ARRIVAL = 1;
  localparam int unsigned HF_PORT_HOME = 2;
  localparam int unsigned HF_PORT_ENGINE = 3;

  // Persistent table lookups
  localparam int unsigned PT_LOOKUP_INTAKE0 = 0;
  localparam int unsigned PT_LOOKUP_ARRIVAL = 6;
  localparam int unsigned PT_LOOKUP_TRACKER = 7;

  // ===========================================================================
  // Streams
  // ===========================================================================

  // OP_TOKENS packet handed to the tracker entry that the tag array names
  typedef struct packed {
    logic [TRK_IDX_W-1:0] entry;
    tsy_pkt_t             pkt;
  } tsy_trk_tokens_t;

  // Home-snoop tracker asks the request engine to give up a transient entry
  typedef struct packed {
    logic [RQE_IDX_W-1:0]   entry;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_rqe_cancel_t;

  // Request engine asks a tracker entry to give the line back
  typedef struct packed {
    logic [TRK_IDX_W-1:0]   entry;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_trk_yield_t;

  // Dirty line that a home-snoop tracker holds, written through the sink
  typedef struct packed {
    logic [TRK_IDX_W-1:0]   entry;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   poison;
    logic [LINE_W-1:0]      data;
  } tsy_home_write_t;

  // ===========================================================================
  // Packet helpers
  // ===========================================================================

  // OP_TOKENS unicast; the router fills lane, bank and crd
  function automatic tsy_pkt_t tokens_pkt(
      tsy_cls_e cls, logic [SOCKET_W-1:0] src, logic [SOCKET_W-1:0] dst, logic [TAG_W-1:0] tag,
      logic [LINE_ADDR_W-1:0] addr, logic [TOKEN_W-1:0] tokens, logic owner, logic dirty,
      logic poison, logic has_data, logic [LINE_W-1:0] data);
    tsy_pkt_t pkt;
    pkt              = '0;
    pkt.hdr.cls      = cls;
    pkt.hdr.opcode   = OP_TOKENS;
    pkt.hdr.src      = src;
    pkt.hdr.dst      = dst;
    pkt.hdr.tag      = tag;
    pkt.hdr.addr     = addr;
    pkt.hdr.tokens   = tokens;
    pkt.hdr.owner    = owner;
    pkt.hdr.dirty    = dirty;
    pkt.hdr.poison   = poison;
    pkt.hdr.has_data = has_data;
    pkt.data         = has_data ? data : '0;
    return pkt;
  endfunction

  // OP_GETS or OP_GETM broadcast
  function automatic tsy_pkt_t request_pkt(logic write, logic [SOCKET_W-1:0] src,
                                           logic [TAG_W-1:0] tag, logic [LINE_ADDR_W-1:0] addr);
    tsy_pkt_t pkt;
    pkt            = '0;
    pkt.hdr.cls    = CLS_REQ;
    pkt.hdr.opcode = write ? OP_GETM : OP_GETS;
    pkt.hdr.src    = src;
    pkt.hdr.bcast  = 1'b1;
    pkt.hdr.tag    = tag;
    pkt.hdr.addr   = addr;
    return pkt;
  endfunction

endpackage
