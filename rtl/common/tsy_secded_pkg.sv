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

  // Codeword position of data bit i, skipping powers of two
  function automatic int unsigned data_position(int unsigned i);
    int unsigned position;
    int unsigned placed;
    position = 2;
    placed   = 0;
    while (1) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (placed == i) begin
          return position;
        end
        placed++;
      end
    end
  endfunction

endpackage
