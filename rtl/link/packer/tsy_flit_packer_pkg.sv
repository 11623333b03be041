// =============================================================================
// tsy_flit_packer_pkg.sv : flit packer sizes and flit descriptor
// =============================================================================

package tsy_flit_packer_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Staging
  // ===========================================================================

  // Header FIFO plus the two-entry window at its head
  localparam int unsigned STAGE_FIFO_DEPTH = 4;
  localparam int unsigned STAGE_WINDOW = 2;

  // One line slot per staged packet, so a line write never waits. Six slots
  // keep the array under the 4,096 bits that would need a macro.
  localparam int unsigned LINE_DEPTH = STAGE_FIFO_DEPTH + STAGE_WINDOW;
  localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH);
  localparam int unsigned LINE_CNT_W = $clog2(LINE_DEPTH + 1);

  // Lines are protected as eight 72/64 SECDED words
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_CHK_W = tsy_secded_pkg::check_bits(WORD_W);
  localparam int unsigned WORD_CODE_W = WORD_W + WORD_CHK_W;
  localparam int unsigned LINE_WORDS = LINE_W / WORD_W;
  localparam int unsigned LINE_CODE_W = LINE_WORDS * WORD_CODE_W;
  localparam int unsigned CHUNK_W = CHUNK_BYTES * 8;

  // ===========================================================================
  // Flit building
  // ===========================================================================

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned POS_W = 3;
  localparam int unsigned BYTES_W = 7;
  localparam int unsigned STARVE_W = 8;
  localparam int unsigned IDLE_W = 8;

  typedef struct packed {
    logic [POS_W-1:0] carry;
    logic [POS_W-1:0] chunks;
    logic             line_queue;
    logic [1:0]       slot_valid;
    logic [1:0]       slot_line;
    logic [1:0]       slot_end_error;
    tsy_hdr_t [1:0]   slot_hdr;
  } tsy_pk_flit_t;

  // Entry of a staging queue; the line sits in the line RAM
  typedef struct packed {
    logic     end_error;
    tsy_hdr_t hdr;
  } tsy_pk_entry_t;

  // Flit as queued for the CXS port
  typedef struct packed {
    logic [BYTES_W-1:0] bytes;
    tsy_cxs_cntl_t      cntl;
    logic [FLIT_W-1:0]  data;
  } tsy_pk_out_t;

endpackage
