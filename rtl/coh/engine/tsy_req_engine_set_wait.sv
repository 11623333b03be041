// =============================================================================
// tsy_req_engine_set_wait.sv : forwarding entries waiting on full sets
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_set_wait
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_req_engine_pkg::*;
#(
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    // Home filter answer that may send a forwarding entry to wait
    input tsy_rqe_answer_t hf_answer_i,

    // Ways freed by the home filter banks
    input tsy_tag_freed_t [HF_BANKS-1:0] freed_i,

    input logic poll_i,

    output logic                                  room_o,
    output logic              [  RQE_ENTRIES-1:0] held_o,
    output logic              [  RQE_ENTRIES-1:0] wake_o,
    output tsy_rqe_set_wait_t [RQE_SET_WAITS-1:0] waited_o,
    output logic                                  backstop_o
);

  localparam int unsigned HF_BANK_W = tag_bank_w(HF_BANKS);
  localparam int unsigned HF_SET_W = tag_set_w(HF_LINES_INST, HF_WAYS, HF_BANKS);

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic [RQE_SET_WAITS-1:0]                      valid_d;
  logic [RQE_SET_WAITS-1:0]                      valid_q;
  logic [RQE_SET_WAITS-1:0][      RQE_IDX_W-1:0] entry_d;
  logic [RQE_SET_WAITS-1:0][      RQE_IDX_W-1:0] entry_q;
  logic [RQE_SET_WAITS-1:0][     TAG_BANK_W-1:0] bank_d;
  logic [RQE_SET_WAITS-1:0][     TAG_BANK_W-1:0] bank_q;
  logic [RQE_SET_WAITS-1:0][      TAG_SET_W-1:0] set_d;
  logic [RQE_SET_WAITS-1:0][      TAG_SET_W-1:0] set_q;
  logic [RQE_SET_WAITS-1:0]                      seen_d;
  logic [RQE_SET_WAITS-1:0]                      seen_q;
  logic [RQE_SET_WAITS-1:0][RQE_SET_POLLS_W-1:0] polls_d;
  logic [RQE_SET_WAITS-1:0][RQE_SET_POLLS_W-1:0] polls_q;

  logic [RQE_SET_WAITS-1:0]                      waiting;
  logic [RQE_SET_WAITS-1:0]                      holding;
  logic [RQE_SET_WAITS-1:0]                      freed_hit;
  logic [RQE_SET_WAITS-1:0]                      take;
  logic [RQE_SET_WAITS-1:0]                      backstop;
  logic [RQE_SET_WAITS-1:0]                      wake;

  for (genvar s = 0; s < RQE_SET_WAITS; s++) begin : g_slot
    tsy_rqe_state_e slot_state;
    tsy_tag_freed_t event_of_bank;
    logic           unused_event_bank;

    assign slot_state = state_i[entry_q[s]];
    assign event_of_bank = freed_i[bank_q[s][HF_BANK_W-1:0]];
    assign unused_event_bank = ^event_of_bank.bank;

    assign waiting[s] = valid_q[s] && (slot_state == RQE_SET_WAIT);
    assign holding[s] = valid_q[s] && ((slot_state == RQE_SET_WAIT) || (slot_state == RQE_ACQ_REQ)
                                       || (slot_state == RQE_ACQ_WAIT));
    assign freed_hit[s] = valid_q[s] && event_of_bank.valid && (event_of_bank.set == set_q[s]);
    assign backstop[s] = waiting[s] && poll_i && (polls_q[s] == '1);
    assign wake[s] = waiting[s] && (take[s] || seen_q[s] || backstop[s]);
  end

  // One freed way wakes one entry, the lowest slot of its set, so that the
  // others do not meet the set full again and name further victims
  always_comb begin
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      take[s] = freed_hit[s];
      for (int t = 0; t < s; t++) begin
        if (freed_hit[t] && (bank_q[t] == bank_q[s]) && (set_q[t] == set_q[s])) begin
          take[s] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Claim on the answer that sends an entry to wait
  // ===========================================================================

  logic                               claim;
  logic           [RQE_SET_WAITS-1:0] free_slots;
  logic           [RQE_SET_WAITS-1:0] claim_pick;
  logic           [  LINE_ADDR_W-1:0] claim_addr;
  logic           [   TAG_BANK_W-1:0] claim_bank;
  logic           [    TAG_SET_W-1:0] claim_set;
  tsy_tag_freed_t                     claim_event;

  assign free_slots = ~valid_q;
  assign claim_pick = free_slots & ~(free_slots - 1'b1);
  assign room_o = (free_slots != '0);

  assign claim       = hf_answer_i.valid && hf_answer_i.load
                       && (hf_answer_i.next == RQE_SET_WAIT) && !held_o[hf_answer_i.index];
  assign claim_addr = entry_i[hf_answer_i.index].addr;
  assign claim_bank = TAG_BANK_W'(tag_bank(claim_addr, HF_BANK_W, HF_SET_W));
  assign claim_set = TAG_SET_W'(claim_addr[HF_BANK_W+:HF_SET_W]);
  assign claim_event = freed_i[claim_bank[HF_BANK_W-1:0]];

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    valid_d = valid_q & holding;
    entry_d = entry_q;
    bank_d  = bank_q;
    set_d   = set_q;
    seen_d  = seen_q;
    polls_d = polls_q;

    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      // A way freed while the entry acquires again is kept for its return
      if (wake[s] || !waiting[s]) begin
        polls_d[s] = '0;
      end else if (poll_i) begin
        polls_d[s] = polls_q[s] + 1'b1;
      end
      if (wake[s]) begin
        seen_d[s] = 1'b0;
      end else if (take[s] && !waiting[s]) begin
        seen_d[s] = 1'b1;
      end

      if (claim && claim_pick[s]) begin
        valid_d[s] = 1'b1;
        entry_d[s] = hf_answer_i.index;
        bank_d[s]  = claim_bank;
        set_d[s]   = claim_set;
        seen_d[s]  = claim_event.valid && (claim_event.set == claim_set);
        polls_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      seen_q  <= '0;
      polls_q <= '0;
    end else begin
      valid_q <= valid_d;
      seen_q  <= seen_d;
      polls_q <= polls_d;
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    bank_q  <= bank_d;
    set_q   <= set_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    held_o     = '0;
    wake_o     = '0;
    backstop_o = 1'b0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      held_o[entry_q[s]] = held_o[entry_q[s]] || valid_q[s];
      wake_o[entry_q[s]] = wake_o[entry_q[s]] || wake[s];
      backstop_o         = backstop_o || (backstop[s] && !take[s] && !seen_q[s]);
      waited_o[s].valid  = valid_q[s];
      waited_o[s].bank   = bank_q[s];
      waited_o[s].set    = set_q[s];
    end
  end

  logic unused_fields;

  assign unused_fields = ^{
    hf_answer_i.wait_agent,
    hf_answer_i.again,
    hf_answer_i.plan,
    hf_answer_i.keep,
    hf_answer_i.restore_tokens,
    hf_answer_i.restore_owner,
    claim_event.bank
  };

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic waiting_unheld;

  always_comb begin
    waiting_unheld = 1'b0;
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if ((state_i[e] == RQE_SET_WAIT) && !held_o[e]) begin
        waiting_unheld = 1'b1;
      end
    end
  end

  `TSY_ASSERT(a_waiting_holds_slot, !waiting_unheld, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_claim_room, claim, room_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_claim_forward, claim,
                 entry_i[hf_answer_i.index].forward && entry_i[hf_answer_i.index].local_line,
                 clk_i, rst_ni)

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_event_check
    `TSY_ASSERT_IF(a_freed_bank, freed_i[b].valid, freed_i[b].bank == TAG_BANK_W'(b), clk_i, rst_ni)
  end

  for (genvar s = 0; s < RQE_SET_WAITS; s++) begin : g_slot_check
    for (genvar t = s + 1; t < RQE_SET_WAITS; t++) begin : g_pair
      `TSY_ASSERT_IF(a_one_slot_per_entry, valid_q[s] && valid_q[t], entry_q[s] != entry_q[t],
                     clk_i, rst_ni)
    end
  end

endmodule
