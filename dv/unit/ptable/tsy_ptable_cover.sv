// =============================================================================
// tsy_ptable_cover.sv : persistent table cover points
// =============================================================================

`include "tsy_assert.svh"

module tsy_ptable_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic second_entry_i,
    input logic marked_found_i
);

  `TSY_COVER(cp_ptable_two_on_line, second_entry_i, clk_i, rst_ni)
  `TSY_COVER(cp_persistent_marking, marked_found_i, clk_i, rst_ni)

endmodule

// An activation of a line that another valid entry holds, and a query that
// finds a marked entry, which holds back the querying slot's activation
bind tsy_ptable tsy_ptable_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .second_entry_i(s1_activate && ((s1_match & ~s1_select_q) != '0)),
    .marked_found_i(query_result_valid_o && query_marked_o)
);
