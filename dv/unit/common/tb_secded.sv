// =============================================================================
// tb_secded.sv : SECDED encoder and decoder against injected errors
// =============================================================================

module tb_secded;

  localparam int unsigned TRIALS = 3000;

  int unsigned checks;
  int unsigned errors;
  int unsigned seed;

  // One width under test
  `define SECDED_CASE(NAME, WIDTH) \
    logic [WIDTH-1:0] NAME``_data, NAME``_stored, NAME``_out; \
    logic [tsy_secded_pkg::check_bits(WIDTH)-1:0] NAME``_check, NAME``_stored_check; \
    logic NAME``_corrected, NAME``_uncorrected; \
    tsy_secded_enc #(.DATA_W(WIDTH)) NAME``_enc ( \
      .data_i (NAME``_data), \
      .check_o(NAME``_check) \
    ); \
    tsy_secded_dec #(.DATA_W(WIDTH)) NAME``_dec ( \
      .data_i       (NAME``_stored), \
      .check_i      (NAME``_stored_check), \
      .data_o       (NAME``_out), \
      .corrected_o  (NAME``_corrected), \
      .uncorrected_o(NAME``_uncorrected) \
    );

  `SECDED_CASE(narrow, 64)
  `SECDED_CASE(header, 128)
  `SECDED_CASE(line, 512)

  // Flip zero, one or two distinct bits of a codeword and check the verdict
  `define SECDED_TRIAL(NAME, WIDTH) \
    begin \
      int unsigned total; \
      int unsigned first; \
      int unsigned second; \
      int unsigned flips; \
      total = WIDTH + tsy_secded_pkg::check_bits(WIDTH); \
      for (int unsigned w = 0; w < WIDTH; w += 32) NAME``_data[w +: 32] = $urandom; \
      #1; \
      NAME``_stored       = NAME``_data; \
      NAME``_stored_check = NAME``_check; \
      flips  = $urandom_range(0, 2); \
      first  = $urandom_range(0, total - 1); \
      second = (first + 1 + $urandom_range(0, total - 2)) % total; \
      if (flips >= 1) begin \
        if (first < WIDTH) NAME``_stored[first] ^= 1'b1; \
        else NAME``_stored_check[first - WIDTH] ^= 1'b1; \
      end \
      if (flips == 2) begin \
        if (second < WIDTH) NAME``_stored[second] ^= 1'b1; \
        else NAME``_stored_check[second - WIDTH] ^= 1'b1; \
      end \
      #1; \
      checks++; \
      if (flips == 0 && (NAME``_corrected || NAME``_uncorrected || NAME``_out != NAME``_data)) begin \
        $error("%s: clean word flagged or changed", `"NAME`"); \
        errors++; \
      end \
      if (flips == 1 && (!NAME``_corrected || NAME``_uncorrected || NAME``_out != NAME``_data)) begin \
        $error("%s: single flip at %0d not corrected", `"NAME`", first); \
        errors++; \
      end \
      if (flips == 2 && (!NAME``_uncorrected || NAME``_corrected)) begin \
        $error("%s: double flip at %0d and %0d not detected", `"NAME`", first, second); \
        errors++; \
      end \
    end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    errors = 0;

    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      `SECDED_TRIAL(narrow, 64)
      `SECDED_TRIAL(header, 128)
      `SECDED_TRIAL(line, 512)
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
