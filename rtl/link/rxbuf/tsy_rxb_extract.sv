// =============================================================================
// tsy_rxb_extract.sv : packet starts and ends of each landed flit
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_extract
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,

    // Landed flit
    input logic                                flit_valid_i,
    input logic          [         FLIT_W-1:0] flit_data_i,
    input tsy_cxs_cntl_t                       flit_cntl_i,
    input logic          [CHUNKS_PER_FLIT-1:0] chunk_perr_i,
    input logic                                cntl_perr_i,

    // Packets of the flit, one cycle later
    output tsy_rxb_start_t [MAX_PKT_PER_FLIT-1:0] start_o,
    output tsy_rxb_end_t   [MAX_PKT_PER_FLIT-1:0] end_o,
    output logic           [          LINE_W-1:0] line_o,
    output logic                                  open_valid_o,
    output logic                                  open_start_o,
    output logic                                  kill_open_o,
    output logic                                  busy_o,

    // Errors
    output logic [LINK_HDR_PARITY_W-1:0] hdr_parity_o,
    output logic                         cntl_parity_o,
    output logic                         data_parity_o,
    output logic                         link_down_req_o
);

  localparam int unsigned PAIR = MAX_PKT_PER_FLIT;

  // ===========================================================================
  // State
  // ===========================================================================

  logic open_d, open_q;
  logic [CHUNK_IDX_W-1:0] open_ptr_d, open_ptr_q;
  tsy_hdr_t open_hdr_d, open_hdr_q;
  logic drop_d, drop_q;
  logic     [  CHUNKS_PER_FLIT-1:0][      HDR_W-1:0] prev_chunk_q;
  logic     [  CHUNKS_PER_FLIT-1:0]                  prev_perr_q;

  // ===========================================================================
  // Flit decode
  // ===========================================================================

  logic     [  CHUNKS_PER_FLIT-1:0][      HDR_W-1:0] chunk;
  logic     [             PAIR-1:0][CHUNK_IDX_W-1:0] start_ptr;
  tsy_hdr_t [             PAIR-1:0]                  start_hdr;
  logic     [             PAIR-1:0]                  start_perr;
  logic     [                  1:0]                  num_ends;
  logic                                              live;
  logic                                              fatal;
  logic     [2*CHUNKS_PER_FLIT-1:0][      HDR_W-1:0] both_chunks;
  logic     [2*CHUNKS_PER_FLIT-1:0]                  both_perr;
  logic     [           LINE_W-1:0]                  open_line;
  logic                                              open_line_perr;

  assign chunk        = flit_data_i;
  assign start_ptr[0] = flit_cntl_i.start0_ptr;
  assign start_ptr[1] = flit_cntl_i.start1_ptr;
  assign num_ends     = 2'(flit_cntl_i.end_[0]) + 2'(flit_cntl_i.end_[1]);

  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      start_hdr[k]  = chunk[start_ptr[k]];
      start_perr[k] = flit_cntl_i.start[k] && chunk_perr_i[start_ptr[k]];
    end
  end

  // Flits that land while the link is disabled or after a fatal error are dropped
  assign live = flit_valid_i && link_en_i && !drop_q;
  assign fatal = live && (cntl_perr_i || (start_perr != '0));

  // Line of the open packet: its header chunk was in the previous flit
  assign both_chunks = {chunk, prev_chunk_q};
  assign both_perr = {chunk_perr_i, prev_perr_q};

  always_comb begin
    open_line      = '0;
    open_line_perr = 1'b0;
    for (int unsigned i = 0; i < CHUNKS_PER_FLIT; i++) begin
      open_line[i*HDR_W+:HDR_W] = both_chunks[32'(open_ptr_q)+1+i];
      open_line_perr |= both_perr[32'(open_ptr_q)+1+i];
    end
  end

  // ===========================================================================
  // Starts and ends
  // ===========================================================================

  tsy_rxb_start_t [PAIR-1:0] start_d;
  tsy_rxb_end_t   [PAIR-1:0] end_d;
  logic                      open_valid_d;
  logic                      open_start_d;
  logic           [PAIR-1:0] closed;
  logic                      data_parity_d;

  always_comb begin
    start_d       = '0;
    end_d         = '0;
    closed        = '0;
    open_valid_d  = 1'b0;
    open_start_d  = 1'b0;
    data_parity_d = 1'b0;

    // A packet open from the previous flit owns the first end
    for (int unsigned j = 0; j < PAIR; j++) begin
      if (flit_cntl_i.end_[j]) begin
        end_d[j].valid     = live && !fatal;
        end_d[j].end_error = flit_cntl_i.end_error[j];
        if (j == 0 && open_q) begin
          end_d[j].src    = SRC_OPEN;
          end_d[j].hdr    = open_hdr_q;
          end_d[j].poison = open_hdr_q.has_data && open_line_perr;
          data_parity_d   = end_d[j].valid && end_d[j].poison && (open_hdr_q.cls != CLS_LINK);
        end else if (j == 1 && !open_q) begin
          end_d[j].src = SRC_START1;
          end_d[j].hdr = start_hdr[1];
          closed[1]    = 1'b1;
        end else begin
          end_d[j].src = SRC_START0;
          end_d[j].hdr = start_hdr[0];
          closed[0]    = 1'b1;
        end
      end
    end

    // The last start without an end stays open
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (flit_cntl_i.start[k]) begin
        start_d[k].valid = live && !fatal;
        start_d[k].hdr   = start_hdr[k];
        if (!closed[k]) begin
          open_valid_d = live && !fatal;
          open_start_d = 1'(k);
        end
      end
    end
  end

  // Open packet and drop state
  always_comb begin
    open_d     = open_q;
    open_ptr_d = open_ptr_q;
    open_hdr_d = open_hdr_q;
    drop_d     = drop_q;

    if (!link_en_i) begin
      open_d = 1'b0;
      drop_d = 1'b0;
    end else if (fatal) begin
      open_d = 1'b0;
      drop_d = 1'b1;
    end else if (live) begin
      open_d     = open_valid_d;
      open_ptr_d = start_ptr[open_start_d];
      open_hdr_d = start_hdr[open_start_d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_ptr_q    <= '0;
      drop_q        <= 1'b0;
      start_o       <= '0;
      end_o         <= '0;
      open_valid_o  <= 1'b0;
      open_start_o  <= 1'b0;
      kill_open_o   <= 1'b0;
      hdr_parity_o  <= '0;
      cntl_parity_o <= 1'b0;
      data_parity_o <= 1'b0;
    end else begin
      open_q        <= open_d;
      open_ptr_q    <= open_ptr_d;
      drop_q        <= drop_d;
      start_o       <= start_d;
      end_o         <= end_d;
      open_valid_o  <= open_valid_d;
      open_start_o  <= open_start_d;
      kill_open_o   <= open_q && (fatal || !link_en_i);
      hdr_parity_o  <= live ? LINK_HDR_PARITY_W'($countones(start_perr)) : '0;
      cntl_parity_o <= live && cntl_perr_i;
      data_parity_o <= data_parity_d;
    end
  end

  // Payload registers, not reset
  always_ff @(posedge clk_i) begin
    if (flit_valid_i) begin
      prev_chunk_q <= chunk;
      prev_perr_q  <= chunk_perr_i;
    end
    if (live && !fatal) begin
      open_hdr_q <= open_hdr_d;
    end
    line_o <= open_line;
  end

  assign link_down_req_o = drop_q;

  // A packet is open, or the packets of the last flit are on their way to the stores
  always_comb begin
    busy_o = open_q;
    for (int unsigned k = 0; k < PAIR; k++) begin
      busy_o |= start_o[k].valid || end_o[k].valid;
    end
  end

  // ===========================================================================
  // Assertions on the incoming control word
  // ===========================================================================

  logic cntl_checked;

  assign cntl_checked = live && !cntl_perr_i;

  `TSY_ASSERT_IF(a_start_packed, cntl_checked, !flit_cntl_i.start[1] || flit_cntl_i.start[0],
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_end_packed, cntl_checked, !flit_cntl_i.end_[1] || flit_cntl_i.end_[0], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_end_error_with_end, cntl_checked,
                 (flit_cntl_i.end_error & ~flit_cntl_i.end_) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_start_order, cntl_checked && flit_cntl_i.start[1],
                 flit_cntl_i.start1_ptr > flit_cntl_i.start0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_end_order, cntl_checked && flit_cntl_i.end_[1],
                 flit_cntl_i.end1_ptr > flit_cntl_i.end0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_open_has_end, cntl_checked && open_q, flit_cntl_i.end_[0], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ends_match, cntl_checked,
                 num_ends <= 2'(open_q) + 2'(flit_cntl_i.start[0]) + 2'(flit_cntl_i.start[1]),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_short_closes, cntl_checked && (start_d[0].valid && closed[0]),
                 !start_hdr[0].has_data, clk_i, rst_ni)

endmodule
