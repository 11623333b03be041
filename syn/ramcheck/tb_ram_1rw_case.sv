// =============================================================================
// tb_ram_1rw_case.sv : one single-port RAM shape against a model
// =============================================================================

module tb_ram_1rw_case
  import tb_ram_pkg::*;
#(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned CASE_ID = 0,
    parameter int unsigned CYCLES  = 4000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic [63:0] signature_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  tsy_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable),
      .write_i     (write),
      .addr_i      (addr),
      .write_data_i(write_data),
      .read_data_o (read_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  logic             fresh;
  logic [     63:0] state;
  int unsigned      recent;

  function automatic logic [WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < FILL_WORDS; i++) begin
      state = next_state(state);
      word  = (word << 32) | MAX_WIDTH'(state[31:0]);
    end
    return WIDTH'(word);
  endfunction

  // Addresses favour the last one used and the ends of the macro banks
  function automatic int unsigned random_addr();
    int unsigned pick;
    int unsigned edge_addr;
    state = next_state(state);
    pick  = 32'(state[35:32]);
    if (pick < 4) begin
      return recent;
    end else if (pick < 8) begin
      edge_addr = (32'(state[31:0]) % ((DEPTH + 127) / 128)) * 128 + ((pick & 1) != 0 ? 127 : 0);
      return (edge_addr < DEPTH) ? edge_addr : DEPTH - 1;
    end
    return 32'(state[31:0]) % DEPTH;
  endfunction

  // Stimulus after the edge, checks and signature before the next
  task automatic check_read();
    if (expected_valid) begin
      checks_o++;
      if (read_data !== expected) begin
        errors_o++;
        $error("%m: read data %h, expected %h", read_data, expected);
      end
    end
    if (fresh) begin
      signature_o = fold(signature_o, MAX_WIDTH'(read_data));
    end
  endtask

  task automatic take_edge();
    @(posedge clk_i);
    if (enable && !write) begin
      expected       = model[addr];
      expected_valid = 1'b1;
    end else if (enable) begin
      model[addr] = write_data;
    end
    fresh = enable && !write;
    #1;
  endtask

  initial begin
    done_o         = 1'b0;
    checks_o       = 0;
    errors_o       = 0;
    signature_o    = '0;
    expected_valid = 1'b0;
    fresh          = 1'b0;
    enable         = 1'b0;
    write          = 1'b0;
    addr           = '0;
    write_data     = '0;
    recent         = 0;
    @(posedge rst_ni);
    state = first_state(seed_i, CASE_ID);

    // Fill
    for (int unsigned a = 0; a < DEPTH; a++) begin
      enable     = 1'b1;
      write      = 1'b1;
      addr       = ADDR_W'(a);
      write_data = random_word();
      take_edge();
    end

    // Random reads and writes
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      state      = next_state(state);
      enable     = (state[1:0] != 2'd0);
      write      = state[2];
      recent     = (state[5:3] == 3'd0) ? recent : random_addr();
      addr       = ADDR_W'(recent);
      write_data = random_word();
      @(negedge clk_i);
      check_read();
      take_edge();
    end

    @(negedge clk_i);
    check_read();
    done_o = 1'b1;
  end

endmodule
