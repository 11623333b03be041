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

  logic [HAM_W-1:0] syndrome;
  logic             parity_error;

  // Syndrome
  always_comb begin
    syndrome = check_i[HAM_W-1:0];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HAM_W; j++) begin
        if (((tsy_secded_pkg::data_position(i) >> j) & 1) != 0) begin
          syndrome[j] ^= data_i[i];
        end
      end
    end
  end

  assign parity_error = ^{data_i, check_i};

  // Single-bit correction
  always_comb begin
    data_o = data_i;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (parity_error && (syndrome == HAM_W'(tsy_secded_pkg::data_position(i)))) begin
        data_o[i] = ~data_i[i];
      end
    end
  end

  // A nonzero syndrome with even overall parity is a double error
  assign corrected_o   = parity_error;
  assign uncorrected_o = !parity_error && (syndrome != '0);

endmodule
