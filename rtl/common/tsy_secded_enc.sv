// =============================================================================
// tsy_secded_enc.sv : SECDED check-bit encoder
// =============================================================================

module tsy_secded_enc #(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned HAM_W = tsy_secded_pkg::hamming_bits(DATA_W),
  localparam int unsigned CHK_W = HAM_W + 1
) (
  input  logic [DATA_W-1:0] data_i,
  output logic [CHK_W-1:0]  check_o
);

  // Data bits covered by each Hamming bit, fixed at elaboration
  function automatic logic [HAM_W-1:0][DATA_W-1:0] build_masks();
    logic [HAM_W-1:0][DATA_W-1:0] masks;
    int unsigned position;
    masks    = '0;
    position = 2;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position = tsy_secded_pkg::next_data_position(position);
      for (int unsigned j = 0; j < HAM_W; j++) begin
        masks[j][i] = ((position >> j) & 1) != 0;
      end
    end
    return masks;
  endfunction

  localparam logic [HAM_W-1:0][DATA_W-1:0] MASKS = build_masks();

  logic [HAM_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAM_W; j++) begin
      hamming[j] = ^(data_i & MASKS[j]);
    end
  end

  // Overall parity over data and Hamming bits
  assign check_o = {^{data_i, hamming}, hamming};

endmodule
