// =============================================================================
// tsy_secded_dec.sv : SECDED syndrome and correction
// =============================================================================

module tsy_secded_dec #(
  parameter int unsigned DATA_W = 64,
  localparam int unsigned HAM_W = tsy_secded_pkg::hamming_bits(DATA_W),
  localparam int unsigned CHK_W = HAM_W + 1
) (
  input  logic [DATA_W-1:0] data_i,
  input  logic [CHK_W-1:0]  check_i,
  output logic [DATA_W-1:0] data_o,
  output logic              corrected_o,
  output logic              uncorrected_o
);

  // Codeword position of each data bit, fixed at elaboration
  function automatic logic [DATA_W-1:0][HAM_W-1:0] build_positions();
    logic [DATA_W-1:0][HAM_W-1:0] positions;
    int unsigned position;
    position = 2;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position     = tsy_secded_pkg::next_data_position(position);
      positions[i] = HAM_W'(position);
    end
    return positions;
  endfunction

  localparam logic [DATA_W-1:0][HAM_W-1:0] POSITIONS = build_positions();

  logic [   CHK_W-1:0] recomputed;
  logic [   HAM_W-1:0] syndrome;
  logic                parity_error;
  logic [2**HAM_W-1:0] flip;

  // Syndrome from the check bits of the data as read
  tsy_secded_enc #(
    .DATA_W(DATA_W)
  ) u_recompute (
    .data_i (data_i),
    .check_o(recomputed)
  );

  assign syndrome = check_i[HAM_W-1:0] ^ recomputed[HAM_W-1:0];

  // Parity over data and every check bit, rebuilt from the recomputed word
  assign parity_error = check_i[HAM_W] ^ recomputed[HAM_W] ^ (^syndrome);

  // Single-bit correction
  // The syndrome is decoded once into a flip per codeword position. Comparing
  // it per data bit made the simulator rebuild the syndrome for every bit.
  assign flip = (2 ** HAM_W)'(parity_error) << syndrome;

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_o[i] = data_i[i] ^ flip[POSITIONS[i]];
    end
  end

  // A nonzero syndrome with even overall parity is a double error
  assign corrected_o   = parity_error;
  assign uncorrected_o = !parity_error && (syndrome != '0);

endmodule
