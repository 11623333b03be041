// =============================================================================
// tb_fifo.sv : FIFO against a queue model
// =============================================================================

module tb_fifo;

  localparam int unsigned WIDTH     = 16;
  localparam int unsigned DEPTH     = 5;
  localparam int unsigned CYCLES    = 20000;
  localparam int unsigned WATCHDOG  = 40000;

  logic             clk;
  logic             rst_n;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [2:0]       count;

  logic [WIDTH-1:0] model_q[$];
  int unsigned      checks;
  int unsigned      errors;
  int unsigned      seed;
  int unsigned      cycle;

  tsy_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .push_valid_i(push_valid),
    .push_ready_o(push_ready),
    .push_data_i (push_data),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus changes after the edge, checks sample before it
  task automatic drive();
    push_valid = ($urandom_range(0, 3) != 0);
    push_data  = WIDTH'($urandom);
    pop_ready  = ($urandom_range(0, 2) != 0);
  endtask

  task automatic check_edge();
    if (pop_valid != (model_q.size() != 0)) begin
      $error("cycle %0d: pop_valid %0b, model holds %0d", cycle, pop_valid, model_q.size());
      errors++;
    end
    if (push_ready != (model_q.size() < DEPTH)) begin
      $error("cycle %0d: push_ready %0b, model holds %0d", cycle, push_ready, model_q.size());
      errors++;
    end
    if (pop_valid && model_q.size() != 0 && pop_data != model_q[0]) begin
      $error("cycle %0d: pop_data %h, expected %h", cycle, pop_data, model_q[0]);
      errors++;
    end
    checks++;
    if (pop_valid && pop_ready && model_q.size() != 0) begin
      void'(model_q.pop_front());
    end
    if (push_valid && push_ready) begin
      model_q.push_back(push_data);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    rst_n  = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset in mid-traffic, then an access in the first cycle after it
      if (cycle == CYCLES / 2) begin
        #1 rst_n = 1'b0;
        model_q.delete();
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
      drive();
      @(negedge clk);
      check_edge();
      @(posedge clk);
      #1;
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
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
