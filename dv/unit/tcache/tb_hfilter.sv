// =============================================================================
// tb_hfilter.sv : home filter, cut to 512 lines
// =============================================================================

module tb_hfilter;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;

  localparam int unsigned LINES = 512;
  localparam int unsigned NUM_REQ = 4;
  localparam int unsigned WAYS = 16;
  localparam int unsigned BANKS = tsy_pkg::HF_BANKS;
  localparam int unsigned SETS = LINES / WAYS / BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TB_PORTS = NUM_REQ + BANKS;

  tb_tag_env #(
      .HF     (1'b1),
      .LINES  (LINES),
      .NUM_REQ(NUM_REQ)
  ) u_env ();

  // ===========================================================================
  // Freed ways against the checked responses
  // ===========================================================================

  // Every response that the model answers as freed must follow exactly one
  // event of its bank and set. The event leaves stage 5 a cycle or more ahead
  // of the response, which waits in its stream.
  int unsigned pending       [BANKS] [SETS];
  int unsigned events_seen;
  int unsigned events_matched;
  int unsigned freed_errors;

  function automatic void freed_fail(string what);
    $error("cycle %0d: %s", u_env.cycle, what);
    freed_errors++;
    u_env.errors++;
  endfunction

  initial begin
    events_seen    = 0;
    events_matched = 0;
    freed_errors   = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SETS; s++) pending[b][s] = 0;
    end
  end

  always @(negedge u_env.clk) begin
    tsy_tag_freed_t [BANKS-1:0] freed;
    freed = u_env.g_dut.u_dut.u_array.freed_o;

    // A reset drops the responses still in the streams, and the testbench
    // stops checking responses a cycle ahead of it
    if (!u_env.rst_n || !u_env.engine_on) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < SETS; s++) pending[b][s] = 0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (freed[b].valid) begin
          events_seen++;
          if (int'(freed[b].bank) != b || int'(freed[b].set) >= SETS) begin
            freed_fail($sformatf("freed event of bank %0d names bank %0d set %0d", b,
                                 freed[b].bank, freed[b].set));
          end else begin
            pending[b][freed[b].set]++;
          end
        end
      end

      for (int p = 0; p < TB_PORTS; p++) begin
        if (u_env.rsp_valid[p] && u_env.rsp_ready[p] && u_env.rsp_status[p] == TRS_FREED) begin
          logic [LINE_ADDR_W-1:0] addr;
          int                     bank;
          int                     set;
          addr = u_env.rsp_addr[p];
          bank = int'(addr[BANK_W-1:0] ^ addr[BANK_W+SET_W+:BANK_W]);
          set  = int'(addr[BANK_W+:SET_W]);
          if (pending[bank][set] == 0) begin
            freed_fail($sformatf("port %0d: line %h freed with no event for bank %0d set %0d", p,
                                 addr, bank, set));
          end else begin
            pending[bank][set]--;
            events_matched++;
          end
        end
      end
    end
  end

  final begin
    int unsigned left;
    left = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SETS; s++) left += pending[b][s];
    end
    $display("freed events: seen %0d matched %0d freed answers %0d", events_seen, events_matched,
             u_env.status_seen[TRS_FREED]);
    if (left != 0 || events_matched != u_env.status_seen[TRS_FREED] || freed_errors != 0) begin
      $error("freed events: %0d without a freed answer, %0d errors", left, freed_errors);
      $display("TEST FAILED freed events");
    end
  end

endmodule
