// =============================================================================
// tsy_secded_pkg.sv : extended Hamming code geometry
// =============================================================================

package tsy_secded_pkg;

  // Hamming check bits for a data width, not counting overall parity
  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned k;
    k = 1;
    while ((1 << k) < data_w + k + 1) begin
      k++;
    end
    return k;
  endfunction

  // Check bits stored with the data
  function automatic int unsigned check_bits(int unsigned data_w);
    return hamming_bits(data_w) + 1;
  endfunction

  // Codeword position of the data bit after the one at the given position,
  // skipping the powers of two that hold the Hamming bits
  function automatic int unsigned next_data_position(int unsigned position);
    int unsigned next;
    next = position + 1;
    if ((next & (next - 1)) == 0) begin
      next++;
    end
    return next;
  endfunction

endpackage
