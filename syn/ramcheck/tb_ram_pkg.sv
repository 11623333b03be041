// =============================================================================
// tb_ram_pkg.sv : random source and read signature of the RAM check
// =============================================================================

package tb_ram_pkg;

  localparam int unsigned FILL_WORDS = 16;
  localparam int unsigned MAX_WIDTH = FILL_WORDS * 32;

  // Stimulus comes from a generator of the testbench's own, so that both
  // builds and both simulators see the same accesses for one seed
  function automatic logic [63:0] next_state(logic [63:0] state);
    logic [63:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 7;
    value ^= value << 17;
    return value;
  endfunction

  function automatic logic [63:0] first_state(int unsigned seed, int unsigned case_id);
    logic [63:0] state;
    state = {32'(seed) ^ 32'h9e37_79b9, 32'(case_id) ^ 32'h7f4a_7c15};
    repeat (4) state = next_state(state);
    return state;
  endfunction

  // Signature of the read data seen after each read
  function automatic logic [63:0] fold(logic [63:0] signature, logic [MAX_WIDTH-1:0] data);
    logic [63:0] folded;
    folded = '0;
    for (int unsigned i = 0; i < MAX_WIDTH / 64; i++) begin
      folded ^= data[i*64+:64];
    end
    return {signature[62:0], signature[63]} ^ folded;
  endfunction

endpackage
