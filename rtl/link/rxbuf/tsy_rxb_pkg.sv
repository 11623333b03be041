// =============================================================================
// tsy_rxb_pkg.sv : receive buffer internal types
// =============================================================================

package tsy_rxb_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Header slot name: bank in the top bit, index below
  localparam int unsigned SLOT_W = RXB_HDR_IDX_W + 1;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned UNREAD_W = $clog2(RXB_HDR_SLOTS + 1);
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS_PER_FLIT);

  // SECDED check bits stored with a header and with a line
  localparam int unsigned HDR_CHK_W = tsy_secded_pkg::check_bits(HDR_W);
  localparam int unsigned LINE_CHK_W = tsy_secded_pkg::check_bits(LINE_W);

  // Credit events a cycle: pops, discards at the end of a packet, discards after a read
  localparam int unsigned OWE_POP = NUM_CQ;
  localparam int unsigned OWE_END = MAX_PKT_PER_FLIT;
  localparam int unsigned OWE_READ = RXB_HDR_BANKS;
  localparam int unsigned OWE_EVENTS = OWE_POP + OWE_END + OWE_READ;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Per stored packet, kept beside its header slot
  typedef struct packed {
    logic                      has_data;
    logic [RXB_DATA_IDX_W-1:0] line;
    logic                      poison;
  } tsy_rxb_meta_t;

  // A packet start found in a flit
  typedef struct packed {
    logic     valid;
    tsy_hdr_t hdr;
  } tsy_rxb_start_t;

  // Where the packet of an end began
  typedef enum logic [1:0] {
    SRC_OPEN   = 2'd0,
    SRC_START0 = 2'd1,
    SRC_START1 = 2'd2
  } tsy_rxb_src_e;

  // A packet end found in a flit
  typedef struct packed {
    logic         valid;
    tsy_rxb_src_e src;
    logic         end_error;
    logic         poison;
    tsy_hdr_t     hdr;
  } tsy_rxb_end_t;

  // One credit owed to the peer
  typedef struct packed {
    logic    valid;
    tsy_cq_e cq;
    logic    bank;
    logic    has_data;
  } tsy_rxb_owe_t;

  // Decoded packet waiting at the head of a credit queue, its line beside it
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    tsy_rxb_meta_t     meta;
    tsy_hdr_t          hdr;
  } tsy_rxb_head_t;

  // Data queue of a credit queue; only response and writeback carry lines
  function automatic tsy_dq_e dq_of(tsy_cq_e cq);
    return (cq == CQ_WB) ? DQ_WB : DQ_RSP;
  endfunction

endpackage
