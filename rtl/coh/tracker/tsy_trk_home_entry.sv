// =============================================================================
// tsy_trk_home_entry.sv : one home-snoop tracker entry
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_entry
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TIMEOUT_W-1:0] req_timeout_i,

    // Allocation for a snoop or for tokens of a line without an entry
    input logic                   alloc_i,
    input logic [LINE_ADDR_W-1:0] alloc_addr_i,
    input logic                   alloc_recall_i,

    // Snoop bound to this entry
    input logic                bind_i,
    input logic [TXN_ID_W-1:0] bind_txn_i,
    input logic                bind_unique_i,

    // Tokens of this entry's line
    input logic                tokens_valid_i,
    input tsy_trk_home_grant_t tokens_i,

    // Home filter answer to this entry's request
    input logic            hf_rsp_valid_i,
    input tsy_tag_status_e hf_rsp_status_i,
    input tsy_agent_t      hf_rsp_agent_i,
    input tsy_hf_fields_t  hf_rsp_fields_i,

    input logic write_done_i,

    // Grants of the shared outputs
    input logic hf_grant_i,
    input logic answer_grant_i,
    input logic data_grant_i,
    input logic bcast_grant_i,
    input logic cancel_grant_i,

    // Persistent table lookups, marked checks and slots
    output logic lookup_valid_o,
    input  logic lookup_grant_i,
    input  logic lookup_done_i,
    input  logic lookup_active_i,
    input  logic lookup_other_i,
    output logic kick_o,

    output logic query_valid_o,
    input  logic query_grant_i,
    input  logic query_done_i,
    input  logic query_marked_i,

    output logic               pact_valid_o,
    output logic               pact_write_o,
    input  logic               pact_grant_i,
    input  logic               pact_accept_i,
    input  logic [PSLOT_W-1:0] pact_slot_i,

    output logic               pdeact_valid_o,
    input  logic               pdeact_grant_i,
    output logic [PSLOT_W-1:0] pdeact_slot_o,

    // Request engine wants the line back
    input logic yield_i,

    output logic                   busy_o,
    output logic                   recall_o,
    output logic                   bindable_o,
    output logic [LINE_ADDR_W-1:0] addr_o,

    output logic           hf_valid_o,
    output tsy_tag_op_e    hf_op_o,
    output tsy_hf_fields_t hf_fields_o,

    output logic                                answer_valid_o,
    output tsy_trk_home_answer_e                answer_kind_o,
    output logic                 [TXN_ID_W-1:0] answer_txn_o,

    // Line buffer read: a data answer first, else a home write
    output logic data_valid_o,
    output logic data_write_o,
    output logic data_poison_o,

    output logic bcast_valid_o,
    output logic bcast_write_o,
    output logic bcast_resend_o,

    output logic                 cancel_valid_o,
    output logic [RQE_IDX_W-1:0] cancel_entry_o,

    output logic released_o,

    // Lookup or marked check started by HOME_POLL
    output logic poll_o
);

  localparam int unsigned COUNT_W = TOKEN_W + 1;

  // ===========================================================================
  // Entry registers
  // ===========================================================================

  tsy_trk_home_state_e state_d, state_q;
  logic [LINE_ADDR_W-1:0] addr_d, addr_q;

  // Snoop of the local home and its answer
  logic snoop_d, snoop_q;
  logic [TXN_ID_W-1:0] txn_d, txn_q;
  tsy_trk_home_need_e need_d, need_q;
  logic answer_d, answer_q;
  tsy_trk_home_answer_e answer_kind_d, answer_kind_q;

  // Tokens the filter held at the acquire, and tokens collected since
  logic [TOKEN_W-1:0] home_tokens_d, home_tokens_q;
  logic home_owner_d, home_owner_q;
  logic filter_wp_d, filter_wp_q;
  logic [TOKEN_W-1:0] held_tokens_d, held_tokens_q;
  logic held_owner_d, held_owner_q;

  // Line buffer and its write to the local home
  logic line_valid_d, line_valid_q;
  logic poison_d, poison_q;
  logic write_needed_d, write_needed_q;
  logic write_busy_d, write_busy_q;

  // Broadcasts and the timer, which also counts the backoff when unbound
  logic bcast_d, bcast_q;
  logic bcast_sent_d, bcast_sent_q;
  logic bcast_write_d, bcast_write_q;
  logic resend_d, resend_q;
  logic [TIMEOUT_W-1:0] timer_d, timer_q;

  logic cancel_d, cancel_q;
  logic [RQE_IDX_W-1:0] cancel_entry_d, cancel_entry_q;

  // Failed broadcasts, and the expiry that waits for its lookup
  logic [HOME_ATTEMPT_W-1:0] attempts_d, attempts_q;
  logic expired_d, expired_q;
  logic resend_go_d, resend_go_q;

  // Lookup of the line: asked, in flight, asked while bound, asked again
  logic lookup_ask_d, lookup_ask_q;
  logic lookup_wait_d, lookup_wait_q;
  logic lookup_bound_d, lookup_bound_q;
  logic lookup_again_d, lookup_again_q;
  logic checked_d, checked_q;

  // Line given up to another socket, and waiting unbound after that
  logic yield_d, yield_q;
  logic yielded_d, yielded_q;

  // Persistent request has no snoop left to serve
  logic served_d, served_q;

  // Home filter eviction: the entry recalls the line, and still wants it
  logic recall_d, recall_q;
  logic recall_open_d, recall_open_q;

  // ===========================================================================
  // Derived state
  // ===========================================================================

  logic [COUNT_W-1:0] total_tokens;
  logic               total_owner;
  logic               all_home;
  logic               writing;
  logic               satisfied;
  logic               collecting;
  logic               timed_out;
  logic               backoff_done;
  logic               has_work;
  logic               answer_data;
  logic               lookup_busy;
  logic               token_work;
  logic               token_work_d;
  logic               persist_work;
  logic               transient;
  logic               timing;
  logic               poll_due;
  logic               attempts_left;
  logic               escalate;
  logic               lookup_start;
  logic               poll_lookup;
  logic               persist_poll;

  // Persistent request
  logic               escalated;
  logic               slot_fixed;
  logic               slot_write;
  logic               persist_cleared;
  logic               finish;

  assign total_tokens = COUNT_W'(home_tokens_q) + COUNT_W'(held_tokens_q);
  assign total_owner  = home_owner_q || held_owner_q;
  assign all_home     = (total_tokens == COUNT_W'(NUM_TOKENS));
  assign writing      = write_needed_q || write_busy_q;
  assign timed_out    = (timer_q >= req_timeout_i);
  assign backoff_done = (timer_q >= TIMEOUT_W'(HOME_BACKOFF));
  assign answer_data  = answer_q && answer_has_data(answer_kind_q);

  // A shared snoop is served by the owner token or by a copy of the line
  always_comb begin
    unique case (need_q)
      NEED_SHARED: satisfied = total_owner || line_valid_q;
      NEED_UNIQUE: satisfied = all_home;
      default:     satisfied = 1'b1;
    endcase
  end

  assign collecting = (state_q == HS_ACTIVE) && !satisfied && !filter_wp_q;

  // An escalated entry stays until its persistent request has served a snoop
  assign lookup_busy = lookup_ask_q || lookup_wait_q;
  assign token_work = (held_tokens_q != '0) || held_owner_q || write_needed_q;
  assign persist_work = escalated && !served_q;
  assign poll_due = (timer_q >= TIMEOUT_W'(HOME_POLL));
  assign attempts_left = (32'(attempts_q) < ATTEMPTS_PERSIST);

  // Broadcasts wait for the line's lookup and stop once the entry escalates
  assign transient = collecting && checked_q && !escalated && !yield_q && attempts_left
                     && !recall_q;
  assign timing = collecting && !yield_q && !expired_q && !resend_go_q && !lookup_busy
                  && (escalated || (bcast_sent_q && !bcast_q && !bcast_grant_i));

  // Tokens, a snoop or a persistent request that still need the way
  assign token_work_d = (held_tokens_d != '0) || held_owner_d || write_needed_d;
  assign has_work = snoop_d || token_work_d || persist_work;

  // A finished recall winds its request up while it still holds the way,
  // so that the next recall can start during its home write. A request
  // without a slot is withdrawn at once, because it has nothing at the
  // table to deactivate.
  assign finish = served_q && ((state_q == HS_UNBOUND) || (recall_q && !recall_open_q)
                               || !slot_fixed);

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    state_d        = state_q;
    addr_d         = addr_q;
    snoop_d        = snoop_q;
    txn_d          = txn_q;
    need_d         = need_q;
    answer_d       = answer_q;
    answer_kind_d  = answer_kind_q;
    home_tokens_d  = home_tokens_q;
    home_owner_d   = home_owner_q;
    filter_wp_d    = filter_wp_q;
    held_tokens_d  = held_tokens_q;
    held_owner_d   = held_owner_q;
    line_valid_d   = line_valid_q;
    poison_d       = poison_q;
    write_needed_d = write_needed_q;
    write_busy_d   = write_busy_q;
    bcast_d        = bcast_q;
    bcast_sent_d   = bcast_sent_q;
    bcast_write_d  = bcast_write_q;
    resend_d       = resend_q;
    timer_d        = timer_q;
    cancel_d       = cancel_q;
    cancel_entry_d = cancel_entry_q;
    attempts_d     = attempts_q;
    expired_d      = expired_q;
    resend_go_d    = resend_go_q;
    lookup_ask_d   = lookup_ask_q;
    lookup_wait_d  = lookup_wait_q;
    lookup_bound_d = lookup_bound_q;
    lookup_again_d = lookup_again_q;
    checked_d      = checked_q;
    yield_d        = yield_q;
    yielded_d      = yielded_q;
    served_d       = served_q;
    recall_d       = recall_q;
    recall_open_d  = recall_open_q;
    escalate       = 1'b0;
    lookup_start   = 1'b0;
    poll_lookup    = 1'b0;
    kick_o         = 1'b0;

    // Grants
    if (hf_grant_i && (state_q == HS_ACQUIRE)) begin
      state_d = HS_ACQ_WAIT;
    end
    if (hf_grant_i && (state_q == HS_RELEASE)) begin
      // Every token goes to the filter with the release
      state_d       = HS_REL_WAIT;
      home_tokens_d = '0;
      home_owner_d  = 1'b0;
      filter_wp_d   = 1'b0;
      held_tokens_d = '0;
      held_owner_d  = 1'b0;
      line_valid_d  = 1'b0;
    end
    if (answer_grant_i) begin
      answer_d = 1'b0;
    end
    if (data_grant_i && answer_data) begin
      answer_d = 1'b0;
    end else if (data_grant_i) begin
      write_needed_d = 1'b0;
      write_busy_d   = 1'b1;
    end
    if (bcast_grant_i) begin
      bcast_d       = 1'b0;
      bcast_sent_d  = 1'b1;
      bcast_write_d = (need_q == NEED_UNIQUE);
      timer_d       = '0;
    end
    if (cancel_grant_i) begin
      cancel_d = 1'b0;
    end
    if (lookup_grant_i) begin
      lookup_ask_d  = 1'b0;
      lookup_wait_d = 1'b1;
    end

    // Decisions on the registered state
    unique case (state_q)
      HS_FREE: begin
        if (alloc_i) begin
          state_d        = HS_ACQUIRE;
          addr_d         = alloc_addr_i;
          snoop_d        = 1'b0;
          need_d         = NEED_NONE;
          answer_d       = 1'b0;
          home_tokens_d  = '0;
          home_owner_d   = 1'b0;
          filter_wp_d    = 1'b0;
          held_tokens_d  = '0;
          held_owner_d   = 1'b0;
          line_valid_d   = 1'b0;
          poison_d       = 1'b0;
          write_needed_d = 1'b0;
          write_busy_d   = 1'b0;
          bcast_d        = 1'b0;
          bcast_sent_d   = 1'b0;
          cancel_d       = 1'b0;
          timer_d        = '0;
          attempts_d     = '0;
          expired_d      = 1'b0;
          resend_go_d    = 1'b0;
          lookup_again_d = 1'b0;
          checked_d      = 1'b0;
          yield_d        = 1'b0;
          yielded_d      = 1'b0;
          served_d       = 1'b0;
          recall_d       = alloc_recall_i;
          recall_open_d  = alloc_recall_i;
          if (alloc_recall_i) begin
            need_d = NEED_UNIQUE;
          end
        end
      end

      HS_ACTIVE: begin
        // A recall is done once every token is home. Dirty data still in
        // the sink is written under the way, which is released after it.
        if (recall_open_q && satisfied && !filter_wp_q) begin
          recall_open_d = 1'b0;
          need_d        = NEED_NONE;
          served_d      = 1'b1;
        end

        // Answer the snoop once the line is settled. Dirty data must reach
        // memory first, so the home is told to retry while it is written.
        if (snoop_q && !answer_q) begin
          if (filter_wp_q || writing || yield_q) begin
            answer_d      = 1'b1;
            answer_kind_d = ANS_RETRY;
            snoop_d       = 1'b0;
          end else if (satisfied) begin
            answer_d = 1'b1;
            snoop_d  = 1'b0;
            need_d   = NEED_NONE;
            served_d = served_q || escalated;
            if (need_q == NEED_UNIQUE) begin
              answer_kind_d = ANS_UNIQUE;
            end else if (total_owner) begin
              answer_kind_d = all_home ? ANS_UNIQUE : ANS_SHARED;
            end else begin
              answer_kind_d = ANS_DATA;
            end
          end
        end

        // Release once nothing is left to answer, write or collect. An
        // escalated entry holds the way for the snoop sent again instead.
        if (!snoop_q && !writing
            && (filter_wp_q || yield_q || (escalated ? served_q : satisfied))) begin
          state_d = HS_RELEASE;
        end

        // Broadcasts: first, upgraded to unique, and again after an expiry
        if (!transient) begin
          bcast_d = 1'b0;
        end else if (!bcast_q && !bcast_grant_i) begin
          if (!bcast_sent_q) begin
            bcast_d  = 1'b1;
            resend_d = 1'b0;
          end else if ((need_q == NEED_UNIQUE) && !bcast_write_q) begin
            bcast_d  = 1'b1;
            resend_d = 1'b0;
          end else if (resend_go_q) begin
            bcast_d     = 1'b1;
            resend_d    = 1'b1;
            resend_go_d = 1'b0;
          end
        end

        // Every expiry looks the line up before the entry goes on
        if (timing && !timed_out) begin
          timer_d = timer_q + 1'b1;
        end else if (timing) begin
          timer_d      = '0;
          expired_d    = 1'b1;
          lookup_start = 1'b1;
        end
      end

      HS_RELEASE: begin
        // A snoop or dirty data that came in meanwhile is handled bound
        if (snoop_q || write_needed_q) begin
          state_d = HS_ACTIVE;
        end
      end

      HS_UNBOUND: begin
        if (!poll_due) begin
          timer_d = timer_q + 1'b1;
        end
        if (yielded_q) begin
          // Snoops are retried while another socket holds the line. Tokens
          // that reach the entry meanwhile go to the filter at once.
          if (snoop_q) begin
            snoop_d       = 1'b0;
            answer_d      = 1'b1;
            answer_kind_d = ANS_RETRY;
          end
          if (!lookup_busy && token_work && backoff_done) begin
            state_d = HS_ACQUIRE;
          end else if (!lookup_busy && poll_due) begin
            timer_d      = '0;
            lookup_start = 1'b1;
            poll_lookup  = 1'b1;
          end
        end else if (snoop_q || token_work || persist_work) begin
          if (backoff_done && !lookup_busy) begin
            state_d = HS_ACQUIRE;
          end
        end else if (!answer_q && !cancel_q && !escalated && !lookup_busy) begin
          state_d = HS_FREE;
        end
      end

      default: begin
      end
    endcase

    // Snoop bound to the entry. A persistent request that already has its
    // slot serves the new snoop as well, so that a retry of it finds the
    // request. One still waiting for its slot is withdrawn. A unique
    // snoop cannot be served by a persistent read, so it is retried and the
    // read is wound up. A recall keeps its need for all eight tokens and
    // retries every snoop.
    if (bind_i && recall_q) begin
      txn_d         = bind_txn_i;
      answer_d      = 1'b1;
      answer_kind_d = ANS_RETRY;
    end else if (bind_i) begin
      snoop_d  = 1'b1;
      txn_d    = bind_txn_i;
      need_d   = bind_unique_i ? NEED_UNIQUE : NEED_SHARED;
      served_d = served_q && !slot_fixed;
      if (bind_unique_i && slot_fixed && !slot_write) begin
        snoop_d       = 1'b0;
        answer_d      = 1'b1;
        answer_kind_d = ANS_RETRY;
        served_d      = 1'b1;
      end
    end

    // Request engine yield, taken only while the entry still collects
    if (yield_i && collecting) begin
      yield_d  = 1'b1;
      escalate = !escalated;
    end

    // Line lookup
    if (lookup_done_i) begin
      lookup_wait_d = 1'b0;
      if (lookup_bound_q && lookup_other_i) begin
        kick_o = 1'b1;
      end
      if (lookup_again_q) begin
        lookup_again_d = 1'b0;
        lookup_ask_d   = 1'b1;
      end else if (lookup_bound_q) begin
        checked_d = 1'b1;
        expired_d = 1'b0;
        if (collecting && lookup_other_i) begin
          // Give the line up while another socket is served
          yield_d  = 1'b1;
          escalate = !escalated;
        end else if (collecting && lookup_active_i) begin
          // No transient attempt while the table holds the line
          escalate = !escalated;
        end else if (collecting && expired_q && !escalated) begin
          attempts_d = attempts_q + 1'b1;
          if (32'(attempts_q) + 1 >= ATTEMPTS_PERSIST) begin
            escalate = 1'b1;
          end else begin
            resend_go_d = 1'b1;
          end
        end
      end else if ((state_q == HS_UNBOUND) && yielded_q) begin
        if (!lookup_other_i) begin
          yielded_d = 1'b0;
          yield_d   = 1'b0;
        end
      end
    end

    // Tokens of the line
    if (tokens_valid_i) begin
      held_tokens_d = held_tokens_d + tokens_i.count;
      held_owner_d  = held_owner_d || tokens_i.owner;
      if (tokens_i.has_data) begin
        line_valid_d = 1'b1;
        poison_d     = tokens_i.poison;
      end
      if (tokens_i.owner && tokens_i.dirty) begin
        write_needed_d = 1'b1;
      end
    end

    if (write_done_i) begin
      write_busy_d = 1'b0;
    end

    // Home filter answers
    if (hf_rsp_valid_i && (state_q == HS_ACQ_WAIT)) begin
      state_d = HS_UNBOUND;
      timer_d = '0;
      unique case (hf_rsp_status_i)
        TRS_ALLOCATED, TRS_ACQUIRED: begin
          state_d       = HS_ACTIVE;
          home_tokens_d = hf_rsp_fields_i.tokens;
          home_owner_d  = hf_rsp_fields_i.owner;
          filter_wp_d   = hf_rsp_fields_i.write_pending;
          bcast_d       = 1'b0;
          bcast_sent_d  = 1'b0;
          resend_go_d   = 1'b0;
          expired_d     = 1'b0;
          checked_d     = 1'b0;
          lookup_start  = 1'b1;

          // A recall goes persistent at once. A line whose writeback is
          // still in the sink is released as found, because the sink
          // needs the way to clear write-pending. A recall that has gone
          // persistent before a yield winds its request up then.
          if (recall_open_q && hf_rsp_fields_i.write_pending) begin
            recall_open_d = 1'b0;
            need_d        = NEED_NONE;
            served_d      = 1'b1;
          end else if (recall_open_q && (hf_rsp_fields_i.tokens != TOKEN_W'(NUM_TOKENS))) begin
            escalate = !escalated;
          end
        end
        TRS_BUSY: begin
          // An engine entry gives the line back when cancelled. Any other
          // agent holds it briefly, so the snoop waits and acquires again.
          if (snoop_d && (hf_rsp_agent_i.kind == AGK_ENGINE)) begin
            snoop_d        = 1'b0;
            answer_d       = 1'b1;
            answer_kind_d  = ANS_RETRY;
            cancel_d       = 1'b1;
            cancel_entry_d = hf_rsp_agent_i.index[RQE_IDX_W-1:0];
          end
        end
        TRS_POISON: begin
          // The set is fenced, so tokens for it cannot be kept
          if (snoop_d) begin
            snoop_d       = 1'b0;
            answer_d      = 1'b1;
            answer_kind_d = ANS_POISON;
            need_d        = NEED_NONE;
          end
          held_tokens_d  = '0;
          held_owner_d   = 1'b0;
          write_needed_d = 1'b0;
        end
        default: begin
          if (snoop_d) begin
            snoop_d       = 1'b0;
            answer_d      = 1'b1;
            answer_kind_d = ANS_RETRY;
          end
        end
      endcase

      // A recall gives up on a line that found an agent or lost its way.
      // Its persistent request, if any, is wound up.
      if (recall_open_q && !(hf_rsp_status_i inside {TRS_ALLOCATED, TRS_ACQUIRED})) begin
        recall_open_d = 1'b0;
        need_d        = NEED_NONE;
        served_d      = 1'b1;
      end
    end

    if (hf_rsp_valid_i && (state_q == HS_REL_WAIT)) begin
      // Tokens that landed during the release are bound again at once, also
      // after a yield, because the filter does not know about them
      if (yield_q && !(token_work_d && !lookup_busy)) begin
        state_d   = HS_UNBOUND;
        yielded_d = 1'b1;
        timer_d   = TIMEOUT_W'(HOME_BACKOFF);
      end else if (has_work && !lookup_busy) begin
        state_d = HS_ACQUIRE;
      end else if (has_work || answer_d || cancel_d || escalated || lookup_busy) begin
        state_d = HS_UNBOUND;
        timer_d = '0;
      end else begin
        state_d = HS_FREE;
      end
    end

    // One lookup in flight. A lookup asked meanwhile follows it, and one
    // not yet sent serves both.
    if (lookup_start && lookup_wait_d) begin
      lookup_again_d = 1'b1;
    end else if (lookup_start) begin
      lookup_ask_d = 1'b1;
    end
    if (lookup_start) begin
      lookup_bound_d = (state_q != HS_UNBOUND);
    end

    // A persistent request with nothing left to serve is wound up. The need
    // is cleared only by an answer other than a retry or by the end of a
    // recall, so a retried snoop keeps the request for the snoop sent again.
    if ((escalated || escalate) && (need_d == NEED_NONE)) begin
      served_d = 1'b1;
    end

    // A recall that is over hands the recall entry on and goes on as an
    // ordinary entry until its home write is acknowledged
    if (persist_cleared) begin
      served_d   = 1'b0;
      attempts_d = '0;
      if (!recall_open_q) begin
        recall_d = 1'b0;
      end
    end

    // An entry never goes free with tokens or a snoop in hand, nor with an
    // answer still to send
    if ((state_d == HS_FREE) && has_work) begin
      state_d = HS_ACQUIRE;
    end else if ((state_d == HS_FREE) && (state_q != HS_FREE) && answer_d) begin
      state_d = HS_UNBOUND;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HS_FREE;
      addr_q         <= '0;
      snoop_q        <= 1'b0;
      txn_q          <= '0;
      need_q         <= NEED_NONE;
      answer_q       <= 1'b0;
      answer_kind_q  <= ANS_RETRY;
      home_tokens_q  <= '0;
      home_owner_q   <= 1'b0;
      filter_wp_q    <= 1'b0;
      held_tokens_q  <= '0;
      held_owner_q   <= 1'b0;
      line_valid_q   <= 1'b0;
      poison_q       <= 1'b0;
      write_needed_q <= 1'b0;
      write_busy_q   <= 1'b0;
      bcast_q        <= 1'b0;
      bcast_sent_q   <= 1'b0;
      bcast_write_q  <= 1'b0;
      resend_q       <= 1'b0;
      timer_q        <= '0;
      cancel_q       <= 1'b0;
      cancel_entry_q <= '0;
      attempts_q     <= '0;
      expired_q      <= 1'b0;
      resend_go_q    <= 1'b0;
      lookup_ask_q   <= 1'b0;
      lookup_wait_q  <= 1'b0;
      lookup_bound_q <= 1'b0;
      lookup_again_q <= 1'b0;
      checked_q      <= 1'b0;
      yield_q        <= 1'b0;
      yielded_q      <= 1'b0;
      served_q       <= 1'b0;
      recall_q       <= 1'b0;
      recall_open_q  <= 1'b0;
    end else begin
      state_q        <= state_d;
      addr_q         <= addr_d;
      snoop_q        <= snoop_d;
      txn_q          <= txn_d;
      need_q         <= need_d;
      answer_q       <= answer_d;
      answer_kind_q  <= answer_kind_d;
      home_tokens_q  <= home_tokens_d;
      home_owner_q   <= home_owner_d;
      filter_wp_q    <= filter_wp_d;
      held_tokens_q  <= held_tokens_d;
      held_owner_q   <= held_owner_d;
      line_valid_q   <= line_valid_d;
      poison_q       <= poison_d;
      write_needed_q <= write_needed_d;
      write_busy_q   <= write_busy_d;
      bcast_q        <= bcast_d;
      bcast_sent_q   <= bcast_sent_d;
      bcast_write_q  <= bcast_write_d;
      resend_q       <= resend_d;
      timer_q        <= timer_d;
      cancel_q       <= cancel_d;
      cancel_entry_q <= cancel_entry_d;
      attempts_q     <= attempts_d;
      expired_q      <= expired_d;
      resend_go_q    <= resend_go_d;
      lookup_ask_q   <= lookup_ask_d;
      lookup_wait_q  <= lookup_wait_d;
      lookup_bound_q <= lookup_bound_d;
      lookup_again_q <= lookup_again_d;
      checked_q      <= checked_d;
      yield_q        <= yield_d;
      yielded_q      <= yielded_d;
      served_q       <= served_d;
      recall_q       <= recall_d;
      recall_open_q  <= recall_open_d;
    end
  end

  // ===========================================================================
  // Persistent request
  // ===========================================================================

  tsy_trk_home_persist u_persist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (escalate),
      .write_i             (need_q == NEED_UNIQUE),
      .finish_i            (finish),
      .query_valid_o       (query_valid_o),
      .query_grant_i       (query_grant_i),
      .query_result_valid_i(query_done_i),
      .query_marked_i      (query_marked_i),
      .pact_valid_o        (pact_valid_o),
      .pact_write_o        (pact_write_o),
      .pact_grant_i        (pact_grant_i),
      .pact_accept_i       (pact_accept_i),
      .pact_slot_i         (pact_slot_i),
      .pdeact_valid_o      (pdeact_valid_o),
      .pdeact_grant_i      (pdeact_grant_i),
      .slot_o              (pdeact_slot_o),
      .poll_o              (persist_poll),
      .escalated_o         (escalated),
      .fixed_o             (slot_fixed),
      .write_o             (slot_write),
      .cleared_o           (persist_cleared)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign busy_o = (state_q != HS_FREE);
  assign recall_o = busy_o && recall_q;
  assign bindable_o = busy_o && !snoop_q && !answer_q;
  assign addr_o = addr_q;

  assign hf_valid_o = (state_q == HS_ACQUIRE)
                      || ((state_q == HS_RELEASE) && !snoop_q && !write_needed_q);
  assign hf_op_o = (state_q == HS_ACQUIRE) ? TOP_ACQUIRE : TOP_RELEASE;

  always_comb begin
    hf_fields_o = '0;
    hf_fields_o.tokens        = all_home || (total_tokens > COUNT_W'(NUM_TOKENS))
                                ? TOKEN_W'(NUM_TOKENS) : total_tokens[TOKEN_W-1:0];
    hf_fields_o.owner = total_owner;
    hf_fields_o.write_pending = filter_wp_q;
  end

  assign answer_valid_o = answer_q && !answer_has_data(answer_kind_q);
  assign answer_kind_o  = answer_kind_q;
  assign answer_txn_o   = txn_q;

  // A home write goes out only while the entry holds the way
  assign data_valid_o   = answer_data || ((state_q == HS_ACTIVE) && write_needed_q);
  assign data_write_o   = !answer_data;
  assign data_poison_o  = poison_q || (answer_kind_q == ANS_POISON);

  assign bcast_valid_o  = bcast_q;
  assign bcast_write_o  = (need_q == NEED_UNIQUE);
  assign bcast_resend_o = resend_q;

  assign cancel_valid_o = cancel_q;
  assign cancel_entry_o = cancel_entry_q;

  assign released_o     = hf_rsp_valid_i && (state_q == HS_REL_WAIT);

  assign lookup_valid_o = lookup_ask_q;

  assign poll_o         = poll_lookup || persist_poll;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_alloc_free, alloc_i, state_q == HS_FREE, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_bind_open, bind_i, bindable_o || alloc_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tokens_busy, tokens_valid_i, busy_o || alloc_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_expected, hf_rsp_valid_i,
                 (state_q == HS_ACQ_WAIT) || (state_q == HS_REL_WAIT), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_release_done, hf_rsp_valid_i && (state_q == HS_REL_WAIT),
                 (hf_rsp_status_i == TRS_OK) || (hf_rsp_status_i == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_acquire_status, hf_rsp_valid_i && (state_q == HS_ACQ_WAIT),
                 !(hf_rsp_status_i inside {TRS_OK, TRS_MISS, TRS_NOT_BOUND, TRS_FREED}), clk_i,
                 rst_ni)
  `TSY_ASSERT(a_tokens_in_range, total_tokens <= COUNT_W'(NUM_TOKENS), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_write_done_expected, write_done_i, write_busy_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_owner, tokens_valid_i && tokens_i.owner, !total_owner, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_answer_txn_kept, answer_q, !bind_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_grant, lookup_grant_i, lookup_ask_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_done, lookup_done_i, lookup_wait_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_again, lookup_again_q, lookup_wait_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_free_settled, (state_q != HS_FREE) && (state_d == HS_FREE),
                 !lookup_busy && !escalated, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_no_bcast_persistent, bcast_valid_o, !slot_fixed, clk_i, rst_ni)
  `TSY_ASSERT(a_attempts_limit, 32'(attempts_q) <= ATTEMPTS_PERSIST, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_persist_serves, escalated && !served_q, need_q != NEED_NONE, clk_i, rst_ni)

endmodule
