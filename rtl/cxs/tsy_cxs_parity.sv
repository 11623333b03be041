// =============================================================================
// tsy_cxs_parity.sv : odd byte parity over a CXS signal
// =============================================================================

module tsy_cxs_parity #(
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned BYTES  = (WIDTH + 7) / 8,
    localparam int unsigned PADDED = BYTES * 8
) (
    input  logic [WIDTH-1:0] data_i,
    output logic [BYTES-1:0] check_o
);

  logic [PADDED-1:0] padded;

  assign padded = PADDED'(data_i);

  // One check bit a byte, set so that the byte and its check bit hold an odd count of ones
  for (genvar b = 0; b < BYTES; b++) begin : g_byte
    assign check_o[b] = ~^padded[b*8+:8];
  end

endmodule
