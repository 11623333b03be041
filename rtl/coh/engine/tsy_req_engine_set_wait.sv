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

    // Home filter answer that may send a forwarding entry to wait, a cycle
    // after its decision
    input tsy_rqe_answer_t hf_answer_i,

    // Ways freed by the home filter banks
    input tsy_tag_freed_t [HF_BANKS-1:0] freed_i,

    // Forwarding acquire and any release taken by the home filter port
    input logic                   issue_valid_i,
    input logic [  RQE_IDX_W-1:0] issue_index_i,
    input logic [LINE_ADDR_W-1:0] issue_addr_i,
    input logic                   release_valid_i,
    input logic [LINE_ADDR_W-1:0] release_addr_i,

    // Done pulse of a home entry, which may have released a way of any set
    input logic home_done_i,

    input logic poll_i,

    // Entry of the home filter answer now applied, and whether a slot
    // holds it
    input  logic              [    RQE_IDX_W-1:0] answer_index_i,
    output logic                                  answer_held_o,

    output logic                                  room_o,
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
  logic [RQE_SET_WAITS-1:0][    RQE_ENTRIES-1:0] mask_d;
  logic [RQE_SET_WAITS-1:0][    RQE_ENTRIES-1:0] mask_q;
  logic [RQE_SET_WAITS-1:0][     TAG_BANK_W-1:0] bank_d;
  logic [RQE_SET_WAITS-1:0][     TAG_BANK_W-1:0] bank_q;
  logic [RQE_SET_WAITS-1:0][      TAG_SET_W-1:0] set_d;
  logic [RQE_SET_WAITS-1:0][      TAG_SET_W-1:0] set_q;
  logic [RQE_SET_WAITS-1:0]                      seen_d;
  logic [RQE_SET_WAITS-1:0]                      seen_q;
  logic [RQE_SET_WAITS-1:0][RQE_SET_POLLS_W-1:0] polls_d;
  logic [RQE_SET_WAITS-1:0][RQE_SET_POLLS_W-1:0] polls_q;
  logic [RQE_SET_WAITS-1:0]                      busy_d;
  logic [RQE_SET_WAITS-1:0]                      busy_q;
  logic [RQE_SET_WAITS-1:0]                      opened_d;
  logic [RQE_SET_WAITS-1:0]                      opened_q;
  logic [RQE_SET_WAITS-1:0]                      woken_q;
  logic [  RQE_ENTRIES-1:0]                      held;

  logic [RQE_SET_WAITS-1:0]                      waiting;
  logic [RQE_SET_WAITS-1:0]                      holding;
  logic [RQE_SET_WAITS-1:0]                      freed_hit;
  logic [RQE_SET_WAITS-1:0]                      open_hit;
  logic [RQE_SET_WAITS-1:0]                      answer_hit;
  logic [RQE_SET_WAITS-1:0]                      take;
  logic [RQE_SET_WAITS-1:0]                      backstop;
  logic [RQE_SET_WAITS-1:0]                      wake;

  // Releases and home done pulses are seen a cycle late, so that the home
  // filter port's entry select and the tracker's done path end at a register
  logic                                          release_valid_q;
  logic [   TAG_BANK_W-1:0]                      release_bank_q;
  logic [    TAG_SET_W-1:0]                      release_set_q;
  logic                                          home_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      home_done_q     <= 1'b0;
    end else begin
      release_valid_q <= release_valid_i;
      home_done_q     <= home_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_valid_i) begin
      release_bank_q <= TAG_BANK_W'(tag_bank(release_addr_i, HF_BANK_W, HF_SET_W));
      release_set_q  <= TAG_SET_W'(release_addr_i[HF_BANK_W+:HF_SET_W]);
    end
  end

  // A set whose every way was bound named no victim. Any release there may
  // leave a way that can be named, so the entry acquires again on it. The
  // wake reaches the entry a cycle later, and the slot takes the entry as
  // no longer waiting from then on.
  // Each slot also keeps its entry as a one-hot mask, so that its state and
  // the entry outputs are gathered and spread without a wide select net
  logic [RQE_ENTRIES-1:0] in_set_wait;
  logic [RQE_ENTRIES-1:0] in_hold;

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_entry_state
    assign in_set_wait[e] = (state_i[e] == RQE_SET_WAIT);
    assign in_hold[e]     = (state_i[e] == RQE_SET_WAIT) || (state_i[e] == RQE_ACQ_REQ)
                            || (state_i[e] == RQE_ACQ_WAIT);
  end

  for (genvar s = 0; s < RQE_SET_WAITS; s++) begin : g_slot
    tsy_tag_freed_t event_of_bank;
    logic           unused_event_bank;

    assign event_of_bank = freed_i[bank_q[s][HF_BANK_W-1:0]];
    assign unused_event_bank = ^event_of_bank.bank;

    assign waiting[s] = valid_q[s] && ((mask_q[s] & in_set_wait) != '0) && !woken_q[s];
    assign holding[s] = valid_q[s] && ((mask_q[s] & in_hold) != '0);
    assign freed_hit[s] = valid_q[s] && event_of_bank.valid && (event_of_bank.set == set_q[s]);
    assign open_hit[s] = valid_q[s] && (home_done_q || (release_valid_q
                                        && (release_bank_q == bank_q[s])
                                        && (release_set_q == set_q[s])));
    assign answer_hit[s] = valid_q[s] && hf_answer_i.valid && hf_answer_i.load
                           && (hf_answer_i.index == entry_q[s]);
    assign backstop[s] = waiting[s] && poll_i && (polls_q[s] == '1);
    assign wake[s]     = waiting[s] && (take[s] || seen_q[s] || backstop[s]
                         || (busy_q[s] && (opened_q[s] || open_hit[s])));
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
  // Acquires in flight
  // ===========================================================================

  // The answer of a forwarding acquire can wait in the response queue while
  // the set's ways are freed, so each acquire keeps what its set saw until
  // the answer is used.
  logic [RQE_SET_FLIGHTS-1:0]                 flight_valid_d;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_valid_q;
  logic [RQE_SET_FLIGHTS-1:0][ RQE_IDX_W-1:0] flight_entry_d;
  logic [RQE_SET_FLIGHTS-1:0][ RQE_IDX_W-1:0] flight_entry_q;
  logic [RQE_SET_FLIGHTS-1:0][TAG_BANK_W-1:0] flight_bank_d;
  logic [RQE_SET_FLIGHTS-1:0][TAG_BANK_W-1:0] flight_bank_q;
  logic [RQE_SET_FLIGHTS-1:0][ TAG_SET_W-1:0] flight_set_d;
  logic [RQE_SET_FLIGHTS-1:0][ TAG_SET_W-1:0] flight_set_q;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_freed_d;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_freed_q;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_opened_d;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_opened_q;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_new_q;

  logic [RQE_SET_FLIGHTS-1:0]                 flight_freed_hit;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_open_hit;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_answered;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_free;
  logic [RQE_SET_FLIGHTS-1:0]                 flight_pick;
  logic                                       flight_start;
  logic                                       issue_held;
  logic [     TAG_BANK_W-1:0]                 issue_bank;
  logic [      TAG_SET_W-1:0]                 issue_set;

  for (genvar f = 0; f < RQE_SET_FLIGHTS; f++) begin : g_flight
    tsy_tag_freed_t event_of_bank;
    logic           unused_event_bank;

    assign event_of_bank = freed_i[flight_bank_q[f][HF_BANK_W-1:0]];
    assign unused_event_bank = ^event_of_bank.bank;

    assign flight_freed_hit[f] = flight_valid_q[f] && event_of_bank.valid
                                 && (event_of_bank.set == flight_set_q[f]);
    // An acquire taken in the cycle of a late seen event came after it
    assign flight_open_hit[f] = flight_valid_q[f] && !flight_new_q[f] && (home_done_q
                                || (release_valid_q && (release_bank_q == flight_bank_q[f])
                                && (release_set_q == flight_set_q[f])));
    assign flight_answered[f] = flight_valid_q[f] && hf_answer_i.valid && hf_answer_i.load
                                && (hf_answer_i.index == flight_entry_q[f]);
  end

  assign issue_bank   = TAG_BANK_W'(tag_bank(issue_addr_i, HF_BANK_W, HF_SET_W));
  assign issue_set    = TAG_SET_W'(issue_addr_i[HF_BANK_W+:HF_SET_W]);

  // An entry that holds a slot records its events there
  assign flight_free  = ~flight_valid_q;
  assign flight_pick  = flight_free & ~(flight_free - 1'b1);
  always_comb begin
    issue_held = 1'b0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      issue_held = issue_held || (valid_q[s] && (entry_q[s] == issue_index_i));
    end
  end

  assign flight_start = issue_valid_i && !issue_held;

  always_comb begin
    flight_valid_d  = flight_valid_q & ~flight_answered;
    flight_entry_d  = flight_entry_q;
    flight_bank_d   = flight_bank_q;
    flight_set_d    = flight_set_q;
    flight_freed_d  = flight_freed_q | flight_freed_hit;
    flight_opened_d = flight_opened_q | flight_open_hit;
    for (int f = 0; f < RQE_SET_FLIGHTS; f++) begin
      if (flight_start && flight_pick[f]) begin
        flight_valid_d[f]  = 1'b1;
        flight_entry_d[f]  = issue_index_i;
        flight_bank_d[f]   = issue_bank;
        flight_set_d[f]    = issue_set;
        flight_freed_d[f]  = 1'b0;
        flight_opened_d[f] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_new_q   <= '0;
    end else begin
      flight_valid_q <= flight_valid_d;
      flight_new_q   <= flight_start ? flight_pick : '0;
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    flight_entry_q  <= flight_entry_d;
    flight_bank_q   <= flight_bank_d;
    flight_set_q    <= flight_set_d;
    flight_freed_q  <= flight_freed_d;
    flight_opened_q <= flight_opened_d;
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

  always_comb begin
    answer_held_o = 1'b0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      answer_held_o = answer_held_o || (valid_q[s] && (entry_q[s] == answer_index_i));
    end
  end

  assign claim       = hf_answer_i.valid && hf_answer_i.load
                       && (hf_answer_i.next == RQE_SET_WAIT) && !answer_held_o;
  assign claim_addr = entry_i[entry_held(hf_answer_i.index)].addr;
  assign claim_bank = TAG_BANK_W'(tag_bank(claim_addr, HF_BANK_W, HF_SET_W));
  assign claim_set = TAG_SET_W'(claim_addr[HF_BANK_W+:HF_SET_W]);
  assign claim_event = freed_i[claim_bank[HF_BANK_W-1:0]];

  // An acquire that found no free record is taken as having seen a freed way
  // and acquires again at once, because its wake may otherwise be lost
  logic claim_recorded;
  logic claim_freed;
  logic claim_opened;

  always_comb begin
    claim_recorded = 1'b0;
    claim_freed    = 1'b0;
    claim_opened   = 1'b0;
    for (int f = 0; f < RQE_SET_FLIGHTS; f++) begin
      if (flight_answered[f]) begin
        claim_recorded = 1'b1;
        claim_freed    = claim_freed || flight_freed_q[f] || flight_freed_hit[f];
        claim_opened   = claim_opened || flight_opened_q[f] || flight_open_hit[f];
      end
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    valid_d = valid_q & holding;
    entry_d = entry_q;
    mask_d = mask_q;
    bank_d = bank_q;
    set_d = set_q;
    seen_d = seen_q;
    polls_d = polls_q;
    busy_d = busy_q;
    opened_d = opened_q;

    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      // A way freed while the entry acquires again is kept for its return
      if (wake[s] || !waiting[s]) begin
        polls_d[s] = '0;
      end else if (poll_i) begin
        polls_d[s] = polls_q[s] + 1'b1;
      end
      if (wake[s]) begin
        seen_d[s]   = 1'b0;
        opened_d[s] = 1'b0;
      end else begin
        if (take[s] && !waiting[s]) begin
          seen_d[s] = 1'b1;
        end
        if (open_hit[s] && !waiting[s]) begin
          opened_d[s] = 1'b1;
        end
      end
      if (answer_hit[s]) begin
        busy_d[s] = hf_answer_i.no_victim;
      end

      if (claim && claim_pick[s]) begin
        valid_d[s] = 1'b1;
        entry_d[s] = hf_answer_i.index;
        mask_d[s] = RQE_ENTRIES'(1) << hf_answer_i.index;
        bank_d[s] = claim_bank;
        set_d[s] = claim_set;
        seen_d[s]   = (claim_event.valid && (claim_event.set == claim_set)) || claim_freed
                      || !claim_recorded;
        opened_d[s] = claim_opened;
        busy_d[s] = hf_answer_i.no_victim;
        polls_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      seen_q   <= '0;
      polls_q  <= '0;
      busy_q   <= '0;
      opened_q <= '0;
      woken_q  <= '0;
    end else begin
      valid_q  <= valid_d;
      seen_q   <= seen_d;
      polls_q  <= polls_d;
      busy_q   <= busy_d;
      opened_q <= opened_d;
      woken_q  <= wake;
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    mask_q  <= mask_d;
    bank_q  <= bank_d;
    set_q   <= set_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Registered, because the slot events, the entry select and the state
  // check are too deep to lie before every entry's next state
  logic [RQE_ENTRIES-1:0] wake_d;
  logic [RQE_ENTRIES-1:0] wake_q;

  always_comb begin
    wake_d = '0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      wake_d = wake_d | (wake[s] ? mask_q[s] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= wake_d;
    end
  end

  assign wake_o = wake_q;

  always_comb begin
    held       = '0;
    backstop_o = 1'b0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      held = held | (valid_q[s] ? mask_q[s] : '0);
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
      if ((state_i[e] == RQE_SET_WAIT) && !held[e]) begin
        waiting_unheld = 1'b1;
      end
    end
  end

  `TSY_ASSERT(a_waiting_holds_slot, !waiting_unheld, clk_i, rst_ni)

  // A woken entry is still waiting, or was freed by an action in the cycle
  // of its wake
  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_wake_check
    `TSY_ASSERT_IF(a_wake_waiting, wake_o[e],
                   (state_i[e] == RQE_SET_WAIT) || (state_i[e] == RQE_FREE), clk_i, rst_ni)
  end
  `TSY_ASSERT_IF(a_claim_room, claim, room_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_answer_held, hf_answer_i.valid, answer_held_o == held[answer_index_i], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_issue_held, issue_valid_i, issue_held == held[issue_index_i], clk_i, rst_ni)

  for (genvar s = 0; s < RQE_SET_WAITS; s++) begin : g_mask_check
    `TSY_ASSERT_IF(a_slot_mask, valid_q[s], mask_q[s] == (RQE_ENTRIES'(1) << entry_q[s]), clk_i,
                   rst_ni)
  end
  `TSY_ASSERT_IF(a_answer_index, hf_answer_i.valid, answer_index_i == hf_answer_i.index, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_claim_forward, claim,
                 entry_i[hf_answer_i.index].forward && entry_i[hf_answer_i.index].local_line,
                 clk_i, rst_ni)

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_event_check
    `TSY_ASSERT_IF(a_freed_bank, freed_i[b].valid, freed_i[b].bank == TAG_BANK_W'(b), clk_i, rst_ni)
  end

  for (genvar f = 0; f < RQE_SET_FLIGHTS; f++) begin : g_flight_check
    for (genvar g = f + 1; g < RQE_SET_FLIGHTS; g++) begin : g_pair
      `TSY_ASSERT_IF(a_one_flight_per_entry, flight_valid_q[f] && flight_valid_q[g],
                     flight_entry_q[f] != flight_entry_q[g], clk_i, rst_ni)
    end
  end

  `TSY_ASSERT_IF(
      a_flight_forward, issue_valid_i,
      entry_i[issue_index_i].forward && entry_i[issue_index_i].local_line && (state_i[issue_index_i] == RQE_ACQ_REQ),
      clk_i, rst_ni)
  `TSY_COVER(c_flight_full, flight_start && (flight_free == '0), clk_i, rst_ni)
  `TSY_COVER(c_wake_in_flight, claim && claim_freed, clk_i, rst_ni)
  `TSY_COVER(c_wake_no_victim, |(waiting & busy_q & (opened_q | open_hit)), clk_i, rst_ni)

  for (genvar s = 0; s < RQE_SET_WAITS; s++) begin : g_slot_check
    for (genvar t = s + 1; t < RQE_SET_WAITS; t++) begin : g_pair
      `TSY_ASSERT_IF(a_one_slot_per_entry, valid_q[s] && valid_q[t], entry_q[s] != entry_q[t],
                     clk_i, rst_ni)
    end
  end

endmodule
