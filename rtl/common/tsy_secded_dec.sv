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

  localparam int unsigned SYN_VALUES = 2 ** HAM_W;
  localparam int unsigned BIT_IDX_W  = (DATA_W > 1) ? $clog2(DATA_W) : 1;

  // Data bit named by each syndrome, above it a flag for syndromes that name
  // one, fixed at elaboration
  function automatic logic [SYN_VALUES-1:0][BIT_IDX_W:0] build_targets();
    logic [SYN_VALUES-1:0][BIT_IDX_W:0] targets;
    int unsigned position;
    for (int unsigned s = 0; s < SYN_VALUES; s++) begin
      targets[s] = '0;
    end
    position = 2;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position          = tsy_secded_pkg::next_data_position(position);
      targets[position] = {1'b1, BIT_IDX_W'(i)};
    end
    return targets;
  endfunction

  localparam logic [SYN_VALUES-1:0][BIT_IDX_W:0] TARGETS = build_targets();

  logic [    CHK_W-1:0] recomputed;
  logic [    HAM_W-1:0] syndrome;
  logic                 parity_error;
  logic                 data_target;
  logic                 flip;
  logic [BIT_IDX_W-1:0] flip_bit;
  logic [   DATA_W-1:0] flip_mask;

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
  // The syndrome selects one data bit from a constant table and only that bit
  // is written. A flip vector over every codeword position, shifted by the
  // syndrome, cost the simulator one wide shift for each data bit.
  assign {data_target, flip_bit} = TARGETS[syndrome];
  assign flip                    = parity_error && data_target;

  always_comb begin
    flip_mask           = '0;
    flip_mask[flip_bit] = flip;
  end

  assign data_o = data_i ^ flip_mask;

  // A nonzero syndrome with even overall parity is a double error
  assign corrected_o   = parity_error;
  assign uncorrected_o = !parity_error && (syndrome != '0);

endmodule
