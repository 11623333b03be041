// =============================================================================
// tb_ram_wrap.sv : RAM wrapper shapes, each against its own model
// =============================================================================

// The same testbench runs on the behavioural wrappers and on the synthesis
// wrappers with the macro models, and prints one read signature a shape.
module tb_ram_wrap;

  localparam int unsigned CASES       = 13;
  localparam int unsigned FIRST_1R1W  = 8;
  localparam int unsigned LEAST_READS = 1000;
  localparam int unsigned WATCHDOG    = 40000;

  logic                    clk;
  logic                    rst_n;
  int unsigned             seed;
  logic        [CASES-1:0] done;
  int unsigned             checks    [CASES];
  int unsigned             errors    [CASES];
  int unsigned             same_word [CASES];
  logic        [     63:0] signature [CASES];
  int unsigned             width     [CASES];
  int unsigned             depth     [CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Single-port shapes: flops, one shallow bank, a part bank, deep banks, one deep macro
  tb_ram_1rw_case #(
      .WIDTH  (40),
      .DEPTH  (64),
      .CASE_ID(0)
  ) u_case0 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[0]),
      .checks_o   (checks[0]),
      .errors_o   (errors[0]),
      .signature_o(signature[0])
  );
  assign same_word[0] = 0;
  assign width[0]     = 40;
  assign depth[0]     = 64;

  tb_ram_1rw_case #(
      .WIDTH  (100),
      .DEPTH  (128),
      .CASE_ID(1)
  ) u_case1 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[1]),
      .checks_o   (checks[1]),
      .errors_o   (errors[1]),
      .signature_o(signature[1])
  );
  assign same_word[1] = 0;
  assign width[1]     = 100;
  assign depth[1]     = 128;

  tb_ram_1rw_case #(
      .WIDTH  (64),
      .DEPTH  (96),
      .CASE_ID(2)
  ) u_case2 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[2]),
      .checks_o   (checks[2]),
      .errors_o   (errors[2]),
      .signature_o(signature[2])
  );
  assign same_word[2] = 0;
  assign width[2]     = 64;
  assign depth[2]     = 96;

  tb_ram_1rw_case #(
      .WIDTH  (70),
      .DEPTH  (600),
      .CASE_ID(3)
  ) u_case3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[3]),
      .checks_o   (checks[3]),
      .errors_o   (errors[3]),
      .signature_o(signature[3])
  );
  assign same_word[3] = 0;
  assign width[3]     = 70;
  assign depth[3]     = 600;

  tb_ram_1rw_case #(
      .WIDTH  (32),
      .DEPTH  (256),
      .CASE_ID(4)
  ) u_case4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[4]),
      .checks_o   (checks[4]),
      .errors_o   (errors[4]),
      .signature_o(signature[4])
  );
  assign same_word[4] = 0;
  assign width[4]     = 32;
  assign depth[4]     = 256;

  // Single-port shapes of 32 words or fewer: one small macro, two columns, a part bank
  tb_ram_1rw_case #(
      .WIDTH  (40),
      .DEPTH  (32),
      .CASE_ID(5)
  ) u_case5 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[5]),
      .checks_o   (checks[5]),
      .errors_o   (errors[5]),
      .signature_o(signature[5])
  );
  assign same_word[5] = 0;
  assign width[5]     = 40;
  assign depth[5]     = 32;

  tb_ram_1rw_case #(
      .WIDTH  (63),
      .DEPTH  (32),
      .CASE_ID(6)
  ) u_case6 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[6]),
      .checks_o   (checks[6]),
      .errors_o   (errors[6]),
      .signature_o(signature[6])
  );
  assign same_word[6] = 0;
  assign width[6]     = 63;
  assign depth[6]     = 32;

  tb_ram_1rw_case #(
      .WIDTH  (85),
      .DEPTH  (16),
      .CASE_ID(7)
  ) u_case7 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[7]),
      .checks_o   (checks[7]),
      .errors_o   (errors[7]),
      .signature_o(signature[7])
  );
  assign same_word[7] = 0;
  assign width[7]     = 85;
  assign depth[7]     = 16;

  // Two-port shapes: flops, one bank of columns, line-wide part banks, narrow deep, one macro
  tb_ram_1r1w_case #(
      .WIDTH  (20),
      .DEPTH  (100),
      .CASE_ID(8)
  ) u_case8 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[8]),
      .checks_o   (checks[8]),
      .errors_o   (errors[8]),
      .same_word_o(same_word[8]),
      .signature_o(signature[8])
  );
  assign width[8] = 20;
  assign depth[8] = 100;

  tb_ram_1r1w_case #(
      .WIDTH  (130),
      .DEPTH  (96),
      .CASE_ID(9)
  ) u_case9 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[9]),
      .checks_o   (checks[9]),
      .errors_o   (errors[9]),
      .same_word_o(same_word[9]),
      .signature_o(signature[9])
  );
  assign width[9] = 130;
  assign depth[9] = 96;

  tb_ram_1r1w_case #(
      .WIDTH  (512),
      .DEPTH  (192),
      .CASE_ID(10)
  ) u_case10 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[10]),
      .checks_o   (checks[10]),
      .errors_o   (errors[10]),
      .same_word_o(same_word[10]),
      .signature_o(signature[10])
  );
  assign width[10] = 512;
  assign depth[10] = 192;

  tb_ram_1r1w_case #(
      .WIDTH  (9),
      .DEPTH  (1024),
      .CASE_ID(11)
  ) u_case11 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[11]),
      .checks_o   (checks[11]),
      .errors_o   (errors[11]),
      .same_word_o(same_word[11]),
      .signature_o(signature[11])
  );
  assign width[11] = 9;
  assign depth[11] = 1024;

  tb_ram_1r1w_case #(
      .WIDTH  (64),
      .DEPTH  (128),
      .CASE_ID(12)
  ) u_case12 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seed_i     (seed),
      .done_o     (done[12]),
      .checks_o   (checks[12]),
      .errors_o   (errors[12]),
      .same_word_o(same_word[12]),
      .signature_o(signature[12])
  );
  assign width[12] = 64;
  assign depth[12] = 128;

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (done == '1);

    // Every shape must have checked reads, and two-port shapes same-word reads
    total_checks = 0;
    total_errors = 0;
    for (int unsigned c = 0; c < CASES; c++) begin
      $display("SIGNATURE case %0d width %0d depth %0d checks %0d same_word %0d signature %h",
               c, width[c], depth[c], checks[c], same_word[c], signature[c]);
      total_checks += checks[c];
      total_errors += errors[c];
      if (checks[c] < LEAST_READS || (c >= FIRST_1R1W && same_word[c] == 0)) begin
        $error("case %0d: too few checks (%0d, %0d of the written word)", c, checks[c], same_word[c]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED checks=%0d", total_checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", total_errors, total_checks);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
