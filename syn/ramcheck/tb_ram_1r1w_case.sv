// =============================================================================
// tb_ram_1r1w_case.sv : one two-port RAM shape against a model
// =============================================================================

module tb_ram_1r1w_case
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
    output int unsigned same_word_o,
    output logic [63:0] signature_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  tsy_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_en),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_en_i   (read_en),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  logic             fresh;
  logic [     63:0] state;

  function automatic logic [WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < FILL_WORDS; i++) begin
      state = next_state(state);
      word  = (word << 32) | MAX_WIDTH'(state[31:0]);
    end
    return WIDTH'(word);
  endfunction

  // Addresses favour the ends of the macro banks
  function automatic int unsigned random_addr();
    int unsigned edge_addr;
    state = next_state(state);
    if (state[35:34] == 2'd0) begin
      edge_addr = (32'(state[31:0]) % ((DEPTH + 127) / 128)) * 128 + (state[33] ? 127 : 0);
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

  // A read of the word written at the same edge returns the old word
  task automatic take_edge();
    @(posedge clk_i);
    if (read_en) begin
      expected       = model[read_addr];
      expected_valid = 1'b1;
      if (write_en && (write_addr == read_addr)) begin
        same_word_o++;
      end
    end
    if (write_en) begin
      model[write_addr] = write_data;
    end
    fresh = read_en;
    #1;
  endtask

  initial begin
    done_o         = 1'b0;
    checks_o       = 0;
    errors_o       = 0;
    same_word_o    = 0;
    signature_o    = '0;
    expected_valid = 1'b0;
    fresh          = 1'b0;
    write_en       = 1'b0;
    write_addr     = '0;
    write_data     = '0;
    read_en        = 1'b0;
    read_addr      = '0;
    @(posedge rst_ni);
    state = first_state(seed_i, CASE_ID);

    // Fill
    for (int unsigned a = 0; a < DEPTH; a++) begin
      write_en   = 1'b1;
      write_addr = ADDR_W'(a);
      write_data = random_word();
      take_edge();
    end
    write_en = 1'b0;

    // Random reads and writes, one in four reads at the written address
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      state      = next_state(state);
      write_en   = state[0];
      read_en    = state[1];
      write_addr = ADDR_W'(random_addr());
      read_addr  = (state[3:2] == 2'd0) ? write_addr : ADDR_W'(random_addr());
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
