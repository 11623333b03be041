// =============================================================================
// tsy_flit_packer_build.sv : flit data and CXSCNTL assembly
// =============================================================================

`include "tsy_assert.svh"

module tsy_flit_packer_build
  import tsy_pkg::*;
  import tsy_flit_packer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scheduled flit and the coded head lines of the line queues
    input logic                                       flit_valid_i,
    input tsy_pk_flit_t                               flit_i,
    input logic         [NUM_DQ-1:0][LINE_CODE_W-1:0] line_code_i,

    // Flit for the output queue
    output logic        out_valid_o,
    output tsy_pk_out_t out_o
);

  // ===========================================================================
  // Line check and correction
  // ===========================================================================

  logic [LINE_CODE_W-1:0] code;
  logic [     LINE_W-1:0] line;
  logic [ LINE_WORDS-1:0] word_uncorrected;
  logic [ LINE_WORDS-1:0] unused_word_corrected;
  logic                   line_error;

  assign code = line_code_i[flit_i.line_queue];

  for (genvar w = 0; w < LINE_WORDS; w++) begin : gen_decode
    tsy_secded_dec #(
        .DATA_W(WORD_W)
    ) u_decode (
        .data_i       (code[w*WORD_CODE_W+:WORD_W]),
        .check_i      (code[w*WORD_CODE_W+WORD_W+:WORD_CHK_W]),
        .data_o       (line[w*WORD_W+:WORD_W]),
        .corrected_o  (unused_word_corrected[w]),
        .uncorrected_o(word_uncorrected[w])
    );
  end

  assign line_error = (word_uncorrected != '0);

  // ===========================================================================
  // Carried line
  // ===========================================================================

  // Every line start runs into the next flit, so its line is kept for it
  logic              line_start;
  logic [LINE_W-1:0] carry_line_q;
  logic              carry_error_q;

  assign line_start = flit_valid_i && (flit_i.slot_line != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_error_q <= 1'b0;
    end else if (line_start) begin
      carry_error_q <= line_error
                     || (flit_i.slot_line[0] ? flit_i.slot_end_error[0] : flit_i.slot_end_error[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_start) begin
      carry_line_q <= line;
    end
  end

  // ===========================================================================
  // Chunks
  // ===========================================================================

  logic [          POS_W-1:0]              carry;
  logic [          POS_W-1:0]              first;
  logic [          POS_W-1:0]              second;
  logic [CHUNKS_PER_FLIT-1:0][CHUNK_W-1:0] chunk;
  logic [CHUNKS_PER_FLIT-1:0][CHUNK_W-1:0] carry_chunks;
  logic [CHUNKS_PER_FLIT-1:0][CHUNK_W-1:0] line_chunks;

  assign carry        = flit_i.carry;
  assign first        = carry;
  assign second       = carry + POS_W'(1);
  assign carry_chunks = carry_line_q;
  assign line_chunks  = line;

  always_comb begin
    for (int unsigned i = 0; i < CHUNKS_PER_FLIT; i++) begin
      chunk[i] = '0;
      if (POS_W'(i) < carry) begin
        chunk[i] = carry_chunks[2'(POS_W'(i)+POS_W'(CHUNKS_PER_FLIT)-carry)];
      end else if (flit_i.slot_valid[0] && (POS_W'(i) == first)) begin
        chunk[i] = flit_i.slot_hdr[0];
      end else if (flit_i.slot_line[0]) begin
        chunk[i] = line_chunks[2'(POS_W'(i)-first-POS_W'(1))];
      end else if (flit_i.slot_valid[1] && (POS_W'(i) == second)) begin
        chunk[i] = flit_i.slot_hdr[1];
      end else if (flit_i.slot_line[1] && (POS_W'(i) > second)) begin
        chunk[i] = line_chunks[2'(POS_W'(i)-second-POS_W'(1))];
      end
    end
  end

  // ===========================================================================
  // CXSCNTL
  // ===========================================================================

  // End pointers name the last 4-byte word of the ending chunk
  function automatic logic [3:0] end_word(logic [1:0] pos);
    return {pos, 2'b11};
  endfunction

  tsy_cxs_cntl_t cntl;
  logic          carry_end;
  logic          first_end;
  logic          second_end;

  assign carry_end  = (carry != '0);
  assign first_end  = flit_i.slot_valid[0] && !flit_i.slot_line[0];
  assign second_end = flit_i.slot_valid[1] && !flit_i.slot_line[1];

  always_comb begin
    cntl            = '0;

    // Starts
    cntl.start      = flit_i.slot_valid;
    cntl.start0_ptr = first[1:0];
    cntl.start1_ptr = flit_i.slot_valid[1] ? second[1:0] : 2'd0;

    // Ends, in chunk order
    if (carry_end) begin
      cntl.end_[0]      = 1'b1;
      cntl.end0_ptr     = end_word(2'(carry - POS_W'(1)));
      cntl.end_error[0] = carry_error_q;
      if (first_end) begin
        cntl.end_[1]      = 1'b1;
        cntl.end1_ptr     = end_word(first[1:0]);
        cntl.end_error[1] = flit_i.slot_end_error[0];
      end
    end else if (first_end) begin
      cntl.end_[0]      = 1'b1;
      cntl.end0_ptr     = end_word(first[1:0]);
      cntl.end_error[0] = flit_i.slot_end_error[0];
      if (second_end) begin
        cntl.end_[1]      = 1'b1;
        cntl.end1_ptr     = end_word(second[1:0]);
        cntl.end_error[1] = flit_i.slot_end_error[1];
      end
    end

    if (!flit_i.slot_valid[0]) begin
      cntl.start0_ptr = 2'd0;
    end
  end

  assign out_valid_o = flit_valid_i;
  assign out_o.data  = chunk;
  assign out_o.cntl  = cntl;
  assign out_o.bytes = BYTES_W'(flit_i.chunks) << $clog2(CHUNK_BYTES);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_not_empty, flit_valid_i, flit_i.chunks != '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_three_ends, flit_valid_i, !(carry_end && first_end && second_end), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_chunk_count, flit_valid_i, flit_i.chunks <= POS_W'(CHUNKS_PER_FLIT), clk_i,
                 rst_ni)

endmodule
