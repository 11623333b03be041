// =============================================================================
// tsy_rxb_landing.sv : landing buffer for received flits
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_landing
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                flit_valid_i,
    input logic          [         FLIT_W-1:0] flit_data_i,
    input tsy_cxs_cntl_t                       flit_cntl_i,
    input logic          [CHUNKS_PER_FLIT-1:0] chunk_perr_i,
    input logic                                cntl_perr_i,

    output logic                                out_valid_o,
    output logic          [         FLIT_W-1:0] out_data_o,
    output tsy_cxs_cntl_t                       out_cntl_o,
    output logic          [CHUNKS_PER_FLIT-1:0] out_chunk_perr_o,
    output logic                                out_cntl_perr_o,

    // The valid above, from a register of its own
    output logic out_valid_q_o,
    output logic slot_free_o
);

  typedef struct packed {
    logic                       cntl_perr;
    logic [CHUNKS_PER_FLIT-1:0] chunk_perr;
    tsy_cxs_cntl_t              cntl;
    logic [FLIT_W-1:0]          data;
  } landed_t;

  localparam int unsigned COUNT_W = $clog2(RXB_LAND_FLITS + 1);

  landed_t               push_entry;
  landed_t               pop_entry;
  logic                  push_ready;
  logic    [COUNT_W-1:0] count;

  assign push_entry = '{
          cntl_perr: cntl_perr_i,
          chunk_perr: chunk_perr_i,
          cntl: flit_cntl_i,
          data: flit_data_i
      };

  // The extractor takes a flit every cycle, so the buffer never backs up
  tsy_fifo #(
      .WIDTH($bits(landed_t)),
      .DEPTH(RXB_LAND_FLITS)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(flit_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (1'b1),
      .pop_data_o  (pop_entry),
      .count_o     (count)
  );

  assign out_data_o       = pop_entry.data;
  assign out_cntl_o       = pop_entry.cntl;
  assign out_chunk_perr_o = pop_entry.chunk_perr;
  assign out_cntl_perr_o  = pop_entry.cntl_perr;

  // The free slot reaches the CXS port from a register of its own, which
  // holds the same value as the FIFO's valid: the count after this cycle's
  // push and pop is nonzero. The valid itself fans out to the extractor, and
  // the copy also serves the empty flag.
  logic slot_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= 1'b0;
    end else begin
      slot_free_q <= (flit_valid_i && push_ready) || (count > COUNT_W'(1));
    end
  end

  assign slot_free_o   = slot_free_q;
  assign out_valid_q_o = slot_free_q;

  `TSY_ASSERT_IF(a_no_overflow, flit_valid_i, push_ready, clk_i, rst_ni)
  `TSY_ASSERT(a_drains, count <= COUNT_W'(1), clk_i, rst_ni)
  `TSY_ASSERT(a_slot_free_valid, slot_free_q == out_valid_o, clk_i, rst_ni)

endmodule
