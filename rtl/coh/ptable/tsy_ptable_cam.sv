// =============================================================================
// tsy_ptable_cam.sv : line address compare over every entry
// =============================================================================

module tsy_ptable_cam
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
(
    input  logic             [LINE_ADDR_W-1:0] addr_i,
    input  tsy_ptable_vec_t                    entry_valid_i,
    input  tsy_ptable_addr_t                   entry_addr_i,
    output tsy_ptable_vec_t                    match_o
);

  always_comb begin
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      for (int unsigned slot = 0; slot < PT_ENTRIES; slot++) begin
        match_o[socket][slot] = entry_valid_i[socket][slot]
                                && (entry_addr_i[socket][slot] == addr_i);
      end
    end
  end

endmodule
