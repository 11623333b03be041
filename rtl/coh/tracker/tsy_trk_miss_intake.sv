// =============================================================================
// tsy_trk_miss_intake.sv : miss entry allocation and acknowledges
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_intake
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
#(
    localparam int unsigned N     = TRK_MISS_ENTRIES,
    localparam int unsigned IDX_W = TRK_MISS_IDX_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Cluster requests; write-backs and evicts go to the copies slots
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  tsy_mesh_creq_t req_i,
    output logic           copy_valid_o,
    input  logic           copy_ready_i,

    // Entries in use, and the entry taken by a request
    input  logic          [    N-1:0] busy_i,
    output logic                      alloc_o,
    output logic          [IDX_W-1:0] alloc_entry_o,
    output tsy_trk_kind_e             alloc_kind_o,
    output logic          [    N-1:0] alloc_vec_o,

    // Acknowledges, registered for the entries to compare
    input  logic           ack_valid_i,
    output logic           ack_ready_o,
    input  tsy_mesh_cack_t ack_i,
    output logic           ack_valid_o,
    output tsy_mesh_cack_t ack_o
);

  // Lowest set bit of an entry vector
  function automatic logic [IDX_W-1:0] lowest(logic [N-1:0] vec);
    lowest = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (vec[i]) begin
        lowest = IDX_W'(i);
      end
    end
  endfunction

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic             req_copy;
  logic             req_miss;
  logic             free_valid_q;
  logic [IDX_W-1:0] free_idx_q;
  logic [    N-1:0] free_all;
  logic [    N-1:0] free_rest;
  logic             alloc;

  assign req_copy      = (req_i.opcode == MREQ_WRITE_BACK) || (req_i.opcode == MREQ_EVICT);
  assign req_miss      = !req_copy;
  assign alloc         = req_valid_i && req_miss && free_valid_q;
  assign copy_valid_o  = req_valid_i && req_copy;
  assign alloc_o       = alloc;
  assign alloc_entry_o = free_idx_q;

  // Ready is qualified by valid, so an idle payload never reaches it
  assign req_ready_o   = req_valid_i && (req_copy ? copy_ready_i : free_valid_q);

  always_comb begin
    unique case (req_i.opcode)
      MREQ_READ_UNIQUE:  alloc_kind_o = MRK_UNIQUE;
      MREQ_CLEAN_UNIQUE: alloc_kind_o = MRK_CLEAN;
      default:           alloc_kind_o = MRK_SHARED;
    endcase
  end

  assign alloc_vec_o = alloc ? (N'(1) << free_idx_q) : '0;

  // The next free entry is picked a cycle ahead. Both candidates, with and
  // without the entry on offer, come from state alone, so the request only
  // drives the final 2:1 choice and never the 192-entry search.
  assign free_all = ~busy_i;
  assign free_rest = ~busy_i & ~(N'(1) << free_idx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= alloc ? (free_rest != '0) : (free_all != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    free_idx_q <= alloc ? lowest(free_rest) : lowest(free_all);
  end

  // ===========================================================================
  // Acknowledges
  // ===========================================================================

  // Registered here because it fans out to every entry, each of which
  // compares it with its own cluster and txn. An acknowledge that no waiting
  // entry takes is dropped.
  logic           ack_valid_q;
  tsy_mesh_cack_t ack_q;

  assign ack_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_valid_i) begin
      ack_q <= ack_i;
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o       = ack_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_req_in_hold, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i), clk_i,
              rst_ni)

endmodule
