// =============================================================================
// tb_scb_wb_merge.sv : writeback merge order, hold and fairness
// =============================================================================

module tb_scb_wb_merge;

  import tsy_pkg::*;

  localparam int unsigned NUM_SRC = 2;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned FAIR_CYCLES = 200;
  localparam int unsigned DRAIN_LIMIT = 200;
  localparam int unsigned SEQ_W = 24;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic     [NUM_SRC-1:0] src_valid;
  logic     [NUM_SRC-1:0] src_ready;
  tsy_pkt_t [NUM_SRC-1:0] src_pkt;
  logic                   merged_valid;
  logic                   merged_ready;
  tsy_pkt_t               merged_pkt;

  tsy_scb_merge #(
    .NUM_SRC(NUM_SRC)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .src_valid_i   (src_valid),
    .src_ready_o   (src_ready),
    .src_pkt_i     (src_pkt),
    .merged_valid_o(merged_valid),
    .merged_ready_i(merged_ready),
    .merged_pkt_o  (merged_pkt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Model
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  int unsigned sent_seq    [NUM_SRC];
  int unsigned expect_seq  [NUM_SRC];
  int unsigned taken       [NUM_SRC];
  int unsigned offer_rate;
  int unsigned ready_rate;
  bit          generate_on;
  bit          held;
  tsy_pkt_t    held_pkt;

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // Source and sequence number sit in the reserved header field
  function automatic tsy_pkt_t make_pkt(int unsigned source);
    tsy_pkt_t pkt;
    pkt          = '0;
    pkt.hdr.cls  = CLS_WB;
    pkt.hdr.rsvd = {1'(source), SEQ_W'(sent_seq[source])};
    pkt.hdr.addr = LINE_ADDR_W'({$urandom, $urandom});
    sent_seq[source]++;
    return pkt;
  endfunction

  // Sampled before the edge
  task automatic check_edge();
    int unsigned source;
    int unsigned seq;

    checks++;
    if (held && (!merged_valid || merged_pkt !== held_pkt)) begin
      fail("merged packet dropped or changed before it was taken");
    end
    held     = merged_valid && !merged_ready;
    held_pkt = merged_pkt;

    checks++;
    if ($countones(src_ready) > 1 || (src_ready & ~src_valid) != '0) begin
      fail($sformatf("ready %b with valid %b", src_ready, src_valid));
    end
    if (merged_valid != (src_valid != '0)) begin
      fail("merged valid does not follow the sources");
    end

    if (merged_valid && merged_ready) begin
      source = merged_pkt.hdr.rsvd[SEQ_W];
      seq    = merged_pkt.hdr.rsvd[SEQ_W-1:0];
      checks++;
      if (!src_ready[source]) begin
        fail($sformatf("packet of source %0d taken without its ready", source));
      end else if (seq != expect_seq[source]) begin
        fail($sformatf("source %0d: seq %0d, expected %0d", source, seq, expect_seq[source]));
      end
      expect_seq[source] = seq + 1;
      taken[source]++;
    end
  endtask

  // Driven after the edge; a source keeps its packet until it is taken
  task automatic drive(logic [NUM_SRC-1:0] accepted);
    for (int s = 0; s < NUM_SRC; s++) begin
      if (accepted[s]) begin
        src_valid[s] = 1'b0;
      end
      if (!src_valid[s] && generate_on && $urandom_range(0, 99) < offer_rate) begin
        src_valid[s] = 1'b1;
        src_pkt[s]   = make_pkt(s);
      end
    end
    merged_ready = $urandom_range(0, 99) < ready_rate;
  endtask

  task automatic step();
    logic [NUM_SRC-1:0] accepted;
    @(negedge clk);
    check_edge();
    accepted = src_valid & src_ready;
    @(posedge clk);
    #1;
    cycle++;
    drive(accepted);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int unsigned waited;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    held         = 1'b0;
    generate_on  = 1'b0;
    src_valid    = '0;
    src_pkt      = '0;
    merged_ready = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      sent_seq[s]   = 0;
      expect_seq[s] = 0;
      taken[s]      = 0;
    end

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (merged_valid !== 1'b0 || src_ready !== '0) begin
        fail("valid or ready high in reset");
      end
    end
    rst_n = 1'b1;

    // Both sources always offering and the router always ready: strict turns
    generate_on = 1'b1;
    offer_rate = 100;
    ready_rate = 100;
    drive('0);
    repeat (FAIR_CYCLES) step();
    checks++;
    if (taken[0] + taken[1] < FAIR_CYCLES - 2 || taken[0] > taken[1] + 1
        || taken[1] > taken[0] + 1) begin
      fail($sformatf(
           "unfair or slow under full load: %0d and %0d in %0d cycles",
           taken[0],
           taken[1],
           FAIR_CYCLES
           ));
    end
    $display("full load: %0d and %0d packets in %0d cycles", taken[0], taken[1], FAIR_CYCLES);

    // Random offers and backpressure
    for (int unsigned phase = 0; phase < RANDOM_CYCLES / 1000; phase++) begin
      offer_rate = $urandom_range(10, 100);
      ready_rate = $urandom_range(5, 100);
      repeat (1000) step();
    end

    // Drain
    generate_on = 1'b0;
    ready_rate  = 100;
    waited      = 0;
    while (src_valid != '0 && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    step();
    for (int s = 0; s < NUM_SRC; s++) begin
      checks++;
      if (expect_seq[s] != sent_seq[s]) begin
        fail($sformatf("source %0d: %0d sent, %0d taken", s, sent_seq[s], expect_seq[s]));
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
