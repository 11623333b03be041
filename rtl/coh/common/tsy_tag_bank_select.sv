// =============================================================================
// tsy_tag_bank_select.sv : tag bank hit select and way masks
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_bank_select
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned WAYS       = 16,
    parameter  int unsigned LINE_TAG_W = 35,
    parameter  type         entry_t    = logic,
    parameter  type         set_t      = logic,
    localparam int unsigned WAY_IDX_W  = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in stage 3 and its registered read
    input logic                  valid_i,
    input logic [LINE_TAG_W-1:0] tag_i,
    input set_t                  view_i,
    input logic [      WAYS-1:0] hit_i,
    input logic [      WAYS-1:0] corr_i,
    input logic [      WAYS-1:0] unc_i,

    // Way limit
    input logic [WAY_IDX_W:0] limit_i,
    input logic [   WAYS-1:0] limit_mask_i,

    // Set write in stage 5, bypassed when bypass_i is high
    input logic                  bypass_i,
    input logic                  write_whole_i,
    input logic [      WAYS-1:0] write_mask_i,
    input set_t                  write_data_i,
    input logic [LINE_TAG_W-1:0] write_tag_i,

    // To the stage 4 registers
    output set_t                   view_o,
    output logic                   hit_any_o,
    output logic   [WAY_IDX_W-1:0] hit_way_o,
    output entry_t                 hit_entry_o,
    output logic   [     WAYS-1:0] free_o,
    output logic   [     WAYS-1:0] evict_o,
    output logic   [     WAYS-1:0] free_all_o,
    output logic   [     WAYS-1:0] evict_all_o,
    output logic   [          2:0] at_limit_o,
    output logic   [          1:0] over_far_o,
    output logic                   fenced_o,
    output logic   [     WAYS-1:0] corr_o,
    output logic   [     WAYS-1:0] unc_o
);

  // ===========================================================================
  // Way helpers
  // ===========================================================================

  function automatic logic [WAY_IDX_W-1:0] lowest(logic [WAYS-1:0] mask);
    logic [WAY_IDX_W-1:0] index;
    index = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        index = WAY_IDX_W'(w);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Hit select, way masks and error summary
  // ===========================================================================

  // A whole-set write comes from a write-back, whose same-set followers replay,
  // or a fence, whose followers complete with poison. Tags are kept by both, so
  // only a single-way write can move a line, and it always writes its own line.
  logic            same_line;
  set_t            view;
  logic [WAYS-1:0] fixed_hit;
  logic [WAYS-1:0] read_hit;
  logic [WAYS-1:0] hit;

  assign same_line = (write_tag_i == tag_i);

  // A corrected way is compared again on its corrected tag and state, beside
  // the bypass compare. Its raw compare can be wrong, and a replayed operation
  // goes on with the corrected word instead of replaying again. A way with an
  // uncorrectable error never hits. Its raw compare can match another line,
  // and a stage-5 write of that way in stage 4 would then clear both the
  // error and the only hit, losing the real hit in another way.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      fixed_hit[w] = (view_i[w].tag == tag_i) && tag_live(view_i[w].state);
      read_hit[w]  = corr_i[w] ? fixed_hit[w] : (hit_i[w] && !unc_i[w]);
    end
  end

  always_comb begin
    view   = view_i;
    hit    = read_hit;
    corr_o = corr_i;
    unc_o  = unc_i;
    for (int w = 0; w < WAYS; w++) begin
      if (bypass_i && write_mask_i[w]) begin
        view[w]   = write_data_i[w];
        hit[w]    = tag_live(write_data_i[w].state) && (write_whole_i ? read_hit[w] : same_line);
        corr_o[w] = 1'b0;
        unc_o[w]  = 1'b0;
      end
    end
  end

  always_comb begin
    view_o      = view;
    hit_any_o   = (hit != '0);
    hit_way_o   = lowest(hit);
    hit_entry_o = view[hit_way_o];
    fenced_o    = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      free_all_o[w] = (view[w].state == TST_INVALID);
      evict_all_o[w] = (view[w].state == TST_VALID) && (view[w].agent.kind == AGK_NONE);
      free_o[w] = free_all_o[w] && limit_mask_i[w];
      evict_o[w] = evict_all_o[w] && limit_mask_i[w];
      // The state of a way with an uncorrectable error is not trusted, as for its hit
      if ((view[w].state == TST_FENCED) && !unc_o[w]) begin
        fenced_o = 1'b1;
      end
    end
  end

  // Live ways against the limit, for the count one lower, as read and one
  // higher, so that stage 4 only selects after its bypass
  always_comb begin
    logic [WAY_IDX_W+1:0] count;
    count = '0;
    for (int w = 0; w < WAYS; w++) begin
      count += (WAY_IDX_W + 2)'(tag_live(view[w].state));
    end
    at_limit_o[0] = (count >= (WAY_IDX_W + 2)'(limit_i) + 1'b1);
    at_limit_o[1] = (count >= (WAY_IDX_W + 2)'(limit_i));
    at_limit_o[2] = (count + 1'b1 >= (WAY_IDX_W + 2)'(limit_i));
    over_far_o[0] = (count >= (WAY_IDX_W + 2)'(limit_i) + (WAY_IDX_W + 2)'(3));
    over_far_o[1] = (count >= (WAY_IDX_W + 2)'(limit_i) + (WAY_IDX_W + 2)'(2));
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_one_way_per_line, valid_i && (corr_o == '0) && (unc_o == '0) && !fenced_o,
                 $onehot0(hit), clk_i, rst_ni)

endmodule
