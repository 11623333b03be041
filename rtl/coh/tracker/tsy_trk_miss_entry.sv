// =============================================================================
// tsy_trk_miss_entry.sv : one local-miss tracker entry
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_entry
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_trk_miss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TIMEOUT_W-1:0] req_timeout_i,

    // Allocation for a cluster request
    input logic                            alloc_i,
    input logic          [LINE_ADDR_W-1:0] alloc_addr_i,
    input logic          [  CLUSTER_W-1:0] alloc_cluster_i,
    input logic          [   TXN_ID_W-1:0] alloc_txn_i,
    input tsy_trk_kind_e                   alloc_kind_i,
    input logic                            alloc_lookup_i,

    // Token cache port
    input logic                           tag_issue_i,
    input logic                           acq_valid_i,
    input tsy_trk_acq_e                   acq_result_i,
    input tsy_tc_fields_t                 acq_fields_i,
    input logic           [RQE_IDX_W-1:0] acq_engine_i,
    input logic                           acq_evict_i,
    input logic                           rel_done_i,
    input logic                           head_i,
    input logic                           wake_i,
    input logic                           evict_wake_i,
    input logic                           acq_slot_busy_i,
    input logic                           evict_freed_i,
    input logic                           set_freed_i,

    // Request engine entries giving up their lines
    input logic                 engine_done_valid_i,
    input logic [RQE_IDX_W-1:0] engine_done_entry_i,

    // Collection
    input logic              bcast_issue_i,
    input logic              token_valid_i,
    input tsy_trk_token_ev_t token_i,
    input logic              snoop_issue_i,
    input logic              snoop_done_valid_i,
    input logic              snoop_done_has_data_i,
    input logic              snoop_done_dirty_i,
    input logic              snoop_done_poison_i,
    input logic              leave_valid_i,
    input tsy_trk_leave_ev_t leave_i,

    // Grant and completion
    input logic                 grant_issue_i,
    input logic                 ack_valid_i,
    input logic [CLUSTER_W-1:0] ack_cluster_i,
    input logic [ TXN_ID_W-1:0] ack_txn_i,

    // Persistent table
    input logic                               lookup_issue_i,
    input logic                               lookup_valid_i,
    input tsy_trk_lookup_ev_t                 lookup_i,
    input logic                               query_issue_i,
    input logic                               query_valid_i,
    input tsy_trk_query_ev_t                  query_i,
    input logic                               inherit_i,
    input logic               [RSV_IDX_W-1:0] inherit_rsv_i,
    input logic               [RSV_COUNT-1:0] rsv_free_i,
    input logic                               kick_issue_i,
    input logic                               yield_i,

    // Requests for shared resources
    output logic                                  want_tag_o,
    output logic                                  tag_release_o,
    output tsy_tc_fields_t                        release_fields_o,
    output logic                                  want_bcast_o,
    output logic                                  bcast_write_o,
    output logic                                  bcast_retry_o,
    output logic                                  want_snoop_o,
    output tsy_msnp_op_e                          snoop_opcode_o,
    output logic               [NUM_CLUSTERS-1:0] snoop_presence_o,
    output logic                                  want_grant_o,
    output tsy_trk_grant_t                        grant_o,
    output logic                                  want_lookup_o,
    output logic                                  want_query_o,
    output logic                                  want_kick_o,
    output tsy_trk_lookup_ev_t                    kick_o,
    output logic                                  decide_o,

    // Status, and busy as it will be in the next cycle
    output logic                   busy_o,
    output logic                   busy_next_o,
    output logic                   accepting_o,
    output logic                   rel_wait_o,
    output logic                   yield_wait_o,
    output logic [LINE_ADDR_W-1:0] addr_o,
    output logic [  ATTEMPT_W-1:0] attempts_o,

    // A backstop wait ran out
    output logic backstop_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  tsy_trk_phase_e phase_d, phase_q;

  logic [LINE_ADDR_W-1:0] addr_q;
  logic [CLUSTER_W-1:0] cluster_q;
  logic [TXN_ID_W-1:0] txn_q;
  tsy_trk_kind_e kind_q;

  logic [TOKEN_W-1:0] tokens_d, tokens_q;
  logic owner_d, owner_q;
  logic dirty_d, dirty_q;
  logic poison_d, poison_q;
  logic data_valid_d, data_valid_q;
  logic [NUM_CLUSTERS-1:0] presence_d, presence_q;
  logic [CLUSTER_W-1:0] responsible_d, responsible_q;
  logic resp_valid_d, resp_valid_q;
  logic [NUM_CLUSTERS-1:0] leave_mask_d, leave_mask_q;

  logic bcast_pending_d, bcast_pending_q;
  logic bcast_retry_d, bcast_retry_q;
  logic [ATTEMPT_W-1:0] attempts_d, attempts_q;
  logic [TIMEOUT_W-1:0] timer_d, timer_q;
  logic engine_wait_d, engine_wait_q;
  logic [RQE_IDX_W-1:0] engine_d, engine_q;
  logic evict_wait_d, evict_wait_q;
  logic slot_wait_d, slot_wait_q;
  logic set_wait_d, set_wait_q;
  logic woken_d, woken_q;
  logic set_woken_d, set_woken_q;
  logic fenced_d, fenced_q;

  // Snoop of the local copies: not started, waiting to issue, in flight, done
  typedef enum logic [1:0] {
    SNP_IDLE = 2'd0,
    SNP_WANT = 2'd1,
    SNP_BUSY = 2'd2,
    SNP_DONE = 2'd3
  } snoop_state_e;

  snoop_state_e snoop_d, snoop_q;
  tsy_msnp_op_e snoop_opcode_d, snoop_opcode_q;
  logic [NUM_CLUSTERS-1:0] snoop_mask_d, snoop_mask_q;

  tsy_trk_grant_t grant_d, grant_q;

  // Persistent table work
  logic lookup_want_d, lookup_want_q;
  logic lookup_wait_d, lookup_wait_q;
  logic query_wait_d, query_wait_q;
  logic bcast_hold_d, bcast_hold_q;
  logic first_acquire_d, first_acquire_q;
  logic kick_d, kick_q;
  tsy_trk_lookup_ev_t kick_payload_d, kick_payload_q;
  tsy_trk_esc_e esc_d, esc_q;
  logic [RSV_IDX_W-1:0] rsv_d, rsv_q;
  logic [POLL_W-1:0] poll_d, poll_q;
  logic yield_pending_d, yield_pending_q;

  // ===========================================================================
  // Derived conditions
  // ===========================================================================

  logic [NUM_CLUSTERS-1:0] requester_bit;
  logic [NUM_CLUSTERS-1:0] presence_live;
  logic [NUM_CLUSTERS-1:0] responsible_bit;
  logic resp_live;
  logic write_kind;
  logic clean_hit;
  logic tokens_ready;
  logic complete;
  logic event_now;
  logic [NUM_CLUSTERS-1:0] snoop_need;
  logic transient;
  logic seeking;
  logic seeking_d, seeking_q;
  logic asking_d, asking_q;
  logic yield_home;
  logic yield_stuck;
  logic yield_last;
  logic yield_now;
  logic rider_free;
  logic ack_own;

  assign requester_bit = NUM_CLUSTERS'(1) << cluster_q;
  assign responsible_bit = NUM_CLUSTERS'(1) << responsible_q;
  assign presence_live = presence_q & ~leave_mask_q;
  assign resp_live = resp_valid_q && ((leave_mask_q & responsible_bit) == '0);
  assign write_kind = (kind_q != MRK_SHARED);
  assign clean_hit = (kind_q == MRK_CLEAN) && ((presence_live & requester_bit) != '0);

  // A read needs a token and the data, or the owner token with a local copy
  assign tokens_ready = write_kind ? (tokens_q == TOKEN_W'(NUM_TOKENS))
                                   : (owner_q || ((tokens_q != '0) && data_valid_q));

  // An acknowledge of another request, or one repeated after its request
  // ended, must not complete this entry
  assign ack_own = ack_valid_i && (ack_cluster_i == cluster_q) && (ack_txn_i == txn_q);

  // Local copies to snoop once the tokens are in
  always_comb begin
    if (write_kind) begin
      snoop_need = presence_live & ~requester_bit;
      // The requester can hold the live responsible copy (a read unique from
      // SO). It answers snoops while its request waits, so it is snooped too.
      if (!clean_hit && resp_live && !data_valid_q) begin
        snoop_need = snoop_need | responsible_bit;
      end
    end else if (owner_q && resp_live && !data_valid_q) begin
      snoop_need = responsible_bit;
    end else begin
      snoop_need = '0;
    end
  end

  // The grant is decided in a cycle without any event, so nothing arrives
  // between the decision and the registered grant.
  assign event_now = token_valid_i || leave_valid_i || snoop_done_valid_i;
  assign complete = tokens_ready && (snoop_q == SNP_DONE) && (data_valid_q || clean_hit)
                    && !event_now;

  // Only a transient request broadcasts, and a request that has finished
  // collecting no longer needs the table
  assign transient = (esc_q == ESC_NONE);
  // Kept in a flop from the next phase, which takes the phase decode off the
  // path into the 192-entry picks
  assign seeking_d = (phase_d != MPH_FREE) && (phase_d != MPH_GRANT) && (phase_d != MPH_ACK_WAIT)
                     && (phase_d != MPH_REL_REQ) && (phase_d != MPH_REL_WAIT)
                     && (phase_d != MPH_REFUSE);
  assign seeking = seeking_q;

  // An entry queued behind an earlier one of its line leaves the marked
  // check and the reservations to the first entry
  assign asking_d = seeking_d && (phase_d != MPH_QUEUED);

  // A yield sends the owner token home when its data is only in the line
  // buffer. When that token is the last one, the copies still present are
  // invalidated first, so that none is left without a token.
  assign yield_home = owner_q && !resp_live;
  assign yield_last = yield_home && (tokens_q == TOKEN_W'(1)) && (presence_live != '0);
  assign yield_stuck = yield_home && !data_valid_q;
  assign yield_now = yield_pending_q && !event_now && (snoop_q == SNP_IDLE) && !tokens_ready
                     && !yield_stuck;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    phase_d         = phase_q;
    tokens_d        = tokens_q;
    owner_d         = owner_q;
    dirty_d         = dirty_q;
    poison_d        = poison_q;
    data_valid_d    = data_valid_q;
    presence_d      = presence_q;
    responsible_d   = responsible_q;
    resp_valid_d    = resp_valid_q;
    leave_mask_d    = leave_mask_q;
    bcast_pending_d = bcast_pending_q;
    bcast_retry_d   = bcast_retry_q;
    attempts_d      = attempts_q;
    timer_d         = timer_q;
    engine_wait_d   = engine_wait_q;
    engine_d        = engine_q;
    evict_wait_d    = evict_wait_q;
    slot_wait_d     = slot_wait_q;
    set_wait_d      = set_wait_q;
    woken_d         = woken_q;
    set_woken_d     = set_woken_q;
    fenced_d        = fenced_q;
    snoop_d         = snoop_q;
    snoop_opcode_d  = snoop_opcode_q;
    snoop_mask_d    = snoop_mask_q;
    grant_d         = grant_q;
    lookup_want_d   = lookup_want_q;
    lookup_wait_d   = lookup_wait_q;
    query_wait_d    = query_wait_q;
    bcast_hold_d    = bcast_hold_q;
    first_acquire_d = first_acquire_q;
    kick_d          = kick_q;
    kick_payload_d  = kick_payload_q;
    esc_d           = esc_q;
    rsv_d           = rsv_q;
    poll_d          = poll_q;
    yield_pending_d = 1'b0;
    rider_free      = 1'b0;

    // -------------------------------------------------------------------------
    // Table answers
    // -------------------------------------------------------------------------

    if (lookup_issue_i) begin
      lookup_want_d = 1'b0;
      lookup_wait_d = 1'b1;
    end

    // One lookup is in flight at a time, so an answer with none wanted is the
    // latest and releases a held broadcast. Any valid entry for the line ends
    // the transient attempts.
    if (lookup_valid_i) begin
      lookup_wait_d = 1'b0;
      if (!lookup_want_q) begin
        bcast_hold_d = 1'b0;
      end
      if (lookup_i.active && transient) begin
        esc_d = ESC_QUERY;
      end
      if (lookup_i.other && (phase_q == MPH_ACTIVE)) begin
        kick_d         = 1'b1;
        kick_payload_d = lookup_i;
      end
    end

    if (kick_issue_i) begin
      kick_d = 1'b0;
    end

    if (query_issue_i) begin
      query_wait_d = 1'b1;
    end
    if (query_valid_i) begin
      query_wait_d = 1'b0;
    end

    unique case (esc_q)
      ESC_QUERY: begin
        if (query_issue_i) begin
          esc_d = ESC_WAIT;
        end
      end
      ESC_WAIT: begin
        if (query_valid_i && seeking) begin
          rsv_d  = query_i.rsv;
          poll_d = POLL_W'(POLL_WAIT);
          if (query_i.rider) begin
            esc_d = ESC_RIDER;
          end else if (query_i.owner && !query_i.marked) begin
            esc_d = ESC_OWNER;
          end else begin
            esc_d = ESC_MARKED;
          end
        end
      end
      ESC_MARKED: begin
        if ((poll_q == '0) || rsv_free_i[rsv_q]) begin
          esc_d = ESC_QUERY;
        end else begin
          poll_d = poll_q - 1'b1;
        end
      end
      // The own request on the line has ended. The rider goes on as a
      // transient request and looks the line up again at once. A reservation
      // can end while the answer that made the entry a rider is on its way,
      // so the rider also asks again every POLL_WAIT cycles.
      ESC_RIDER: begin
        if (rsv_free_i[rsv_q]) begin
          esc_d         = ESC_NONE;
          lookup_want_d = 1'b1;
          rider_free    = 1'b1;
        end else if (poll_q == '0) begin
          esc_d = ESC_QUERY;
        end else begin
          poll_d = poll_q - 1'b1;
        end
      end
      default: begin
      end
    endcase

    if (inherit_i) begin
      esc_d = ESC_OWNER;
      rsv_d = inherit_rsv_i;
    end

    // -------------------------------------------------------------------------
    // Phases
    // -------------------------------------------------------------------------

    unique case (phase_q)
      MPH_FREE: begin
        if (alloc_i) begin
          phase_d         = MPH_QUEUED;
          leave_mask_d    = '0;
          attempts_d      = '0;
          esc_d           = ESC_NONE;
          lookup_want_d   = !alloc_lookup_i;
          lookup_wait_d   = alloc_lookup_i;
          bcast_hold_d    = 1'b1;
          first_acquire_d = 1'b1;
          kick_d          = 1'b0;
          fenced_d        = 1'b0;
        end
      end

      MPH_ACQ_REQ: begin
        if (tag_issue_i) begin
          phase_d     = MPH_ACQ_WAIT;
          woken_d     = 1'b0;
          set_woken_d = 1'b0;
        end
      end

      // A slot can end, or a way of the set be freed, after the bank refused
      // the acquire and before the answer arrives, so every such event seen
      // meanwhile is kept for the answer
      MPH_ACQ_WAIT: begin
        if (evict_freed_i) begin
          woken_d = 1'b1;
        end
        if (set_freed_i) begin
          set_woken_d = 1'b1;
        end
        if (acq_valid_i) begin
          first_acquire_d = 1'b0;
          unique case (acq_result_i)
            ACQ_BOUND: begin
              phase_d       = MPH_ACTIVE;
              tokens_d      = acq_fields_i.tokens;
              owner_d       = acq_fields_i.owner;
              dirty_d       = acq_fields_i.dirty;
              presence_d    = acq_fields_i.presence;
              responsible_d = acq_fields_i.responsible;
              resp_valid_d  = acq_fields_i.resp_valid;
              poison_d      = 1'b0;
              data_valid_d  = 1'b0;
              snoop_d       = SNP_IDLE;
              bcast_retry_d = 1'b0;
              timer_d       = req_timeout_i;
              lookup_want_d = 1'b1;
              // The lookup made at allocation is too old once the request
              // has waited, so this one decides on the broadcast
              if (!first_acquire_q) begin
                bcast_hold_d = 1'b1;
              end
              // Broadcast unless the socket already holds what it needs
              if (kind_q != MRK_SHARED) begin
                bcast_pending_d = (acq_fields_i.tokens != TOKEN_W'(NUM_TOKENS));
              end else begin
                bcast_pending_d = !acq_fields_i.owner;
              end
            end
            // A fenced set answers with a poisoned line of zeros, which
            // the cluster acknowledges like any other data
            ACQ_REFUSE: begin
              phase_d = MPH_REFUSE;
              fenced_d = 1'b1;
              grant_d = '{
                  writeback: 1'b0,
                  with_data: 1'b1,
                  fenced: 1'b1,
                  cluster: cluster_q,
                  txn: txn_q,
                  state: write_kind ? MST_UC : MST_SC,
                  dirty: 1'b0,
                  poison: 1'b1
              };
            end
            default: begin
              phase_d = MPH_RETRY;
              timer_d = TIMEOUT_W'(RETRY_WAIT);
              engine_wait_d = (acq_result_i == ACQ_ENGINE);
              engine_d = acq_engine_i;
              evict_wait_d = (acq_result_i == ACQ_FULL) && acq_evict_i;
              // A full set whose victim found no slot, and a line under
              // eviction, wait for a slot to end. A slot that ended before
              // the answer arrived is tried again at once.
              slot_wait_d   = ((acq_result_i == ACQ_FULL) && !acq_evict_i)
                              || ((acq_result_i == ACQ_EVICTING) && acq_slot_busy_i);
              // A set with every way bound waits for one of its ways to free
              set_wait_d = (acq_result_i == ACQ_SET_BUSY);
              if (((acq_result_i == ACQ_EVICTING) && !acq_slot_busy_i)
                  || (slot_wait_d && (woken_q || evict_freed_i))
                  || ((slot_wait_d || set_wait_d) && (set_woken_q || set_freed_i))) begin
                phase_d     = MPH_ACQ_REQ;
                slot_wait_d = 1'b0;
                set_wait_d  = 1'b0;
              end
            end
          endcase
        end
      end

      // A fill whose victim is being evicted waits for that eviction alone
      MPH_RETRY: begin
        if (evict_wait_q) begin
          if (evict_wake_i) begin
            phase_d      = MPH_ACQ_REQ;
            evict_wait_d = 1'b0;
          end
        end else if (slot_wait_q) begin
          // The timer stays as a backstop, because a release that unbinds a
          // way without freeing it sends no event
          if (evict_freed_i || set_freed_i || (timer_q == '0)) begin
            phase_d     = MPH_ACQ_REQ;
            slot_wait_d = 1'b0;
          end else begin
            timer_d = timer_q - 1'b1;
          end
        end else if ((timer_q == '0) || (set_wait_q && set_freed_i)
                     || (engine_wait_q && engine_done_valid_i
                         && (engine_done_entry_i == engine_q))) begin
          phase_d       = MPH_ACQ_REQ;
          engine_wait_d = 1'b0;
          set_wait_d    = 1'b0;
        end else begin
          timer_d = timer_q - 1'b1;
        end
      end

      // The lookup made at allocation is too old for an entry that waited
      // behind another, so its bind looks the line up again
      MPH_QUEUED: begin
        if (head_i) begin
          phase_d = MPH_ACQ_REQ;
        end
        if (wake_i) begin
          phase_d         = MPH_ACQ_REQ;
          first_acquire_d = 1'b0;
        end
      end

      MPH_ACTIVE: begin
        // Collection
        if (token_valid_i) begin
          tokens_d = tokens_q + token_i.tokens;
          owner_d  = owner_q || token_i.owner;
          dirty_d  = dirty_d || token_i.dirty;
          poison_d = poison_d || token_i.poison;
          if (token_i.has_data) begin
            data_valid_d = 1'b1;
          end
        end
        if (leave_valid_i) begin
          leave_mask_d[leave_i.cluster] = 1'b1;
          if (leave_i.has_data) begin
            data_valid_d = 1'b1;
            dirty_d      = dirty_d || leave_i.dirty;
            poison_d     = poison_d || leave_i.poison;
          end
        end

        // Broadcast and timeout. Every expiry looks the line up, and a
        // transient request that has used its attempts escalates.
        if (bcast_issue_i) begin
          bcast_pending_d = 1'b0;
          bcast_retry_d   = 1'b0;
          timer_d         = req_timeout_i;
          if (attempts_q != '1) begin
            attempts_d = attempts_q + 1'b1;
          end
        end else if (!transient) begin
          bcast_pending_d = 1'b0;
          bcast_retry_d   = 1'b0;
        end
        if (!bcast_issue_i && !tokens_ready && !bcast_pending_d) begin
          if ((timer_q == '0) || rider_free) begin
            timer_d       = req_timeout_i;
            lookup_want_d = 1'b1;
            bcast_hold_d  = 1'b1;
            if (esc_d == ESC_NONE) begin
              if (32'(attempts_q) >= ATTEMPTS_PERSIST) begin
                esc_d = ESC_QUERY;
              end else begin
                bcast_pending_d = 1'b1;
                bcast_retry_d   = 1'b1;
              end
            end
          end else begin
            timer_d = timer_q - 1'b1;
          end
        end

        // Yield: hand the collected tokens back to the way
        yield_pending_d = yield_pending_q || yield_i;
        if (yield_now) begin
          yield_pending_d = 1'b0;
          if (yield_home) begin
            phase_d = yield_last ? MPH_YIELD_SNOOP : MPH_YIELD_WB;
            if (yield_last) begin
              snoop_opcode_d = MSNP_CLEAN_INV;
              snoop_mask_d   = presence_live;
              snoop_d        = SNP_WANT;
            end
            grant_d = '{
                writeback: 1'b1,
                with_data: 1'b1,
                fenced: 1'b0,
                cluster: cluster_q,
                txn: txn_q,
                state: MST_I,
                dirty: dirty_q,
                poison: poison_q
            };
          end else begin
            phase_d = MPH_YIELD_REL;
          end
        end else if (yield_pending_q && !event_now) begin
          yield_pending_d = 1'b0;
        end

        // Local snoop once the tokens are in
        unique case (snoop_q)
          SNP_IDLE: begin
            if (tokens_ready && !event_now) begin
              snoop_opcode_d = write_kind ? MSNP_UNIQUE : MSNP_SHARED;
              snoop_mask_d   = snoop_need;
              snoop_d        = (snoop_need != '0) ? SNP_WANT : SNP_DONE;
            end
          end
          SNP_WANT: begin
            if (snoop_issue_i) begin
              snoop_d = SNP_BUSY;
            end
          end
          SNP_BUSY: begin
            if (snoop_done_valid_i) begin
              snoop_d = SNP_DONE;
              if (snoop_done_has_data_i) begin
                data_valid_d = 1'b1;
                dirty_d      = dirty_d || snoop_done_dirty_i;
                poison_d     = poison_d || snoop_done_poison_i;
              end
            end
          end
          default: begin
          end
        endcase

        if (complete) begin
          phase_d = MPH_GRANT;
          grant_d = '{
              writeback: 1'b0,
              with_data: !clean_hit,
              fenced: 1'b0,
              cluster: cluster_q,
              txn: txn_q,
              state: MST_SC,
              dirty: 1'b0,
              poison: poison_q
          };
          if (write_kind) begin
            grant_d.state = dirty_q ? MST_UD : MST_UC;
            grant_d.dirty = dirty_q;
          end else if (owner_q && !resp_live) begin
            // Responsibility passes with the owner token and the dirty flag
            grant_d.state = MST_SO;
            grant_d.dirty = dirty_q;
          end
        end
      end

      MPH_GRANT: begin
        if (grant_issue_i) begin
          phase_d = MPH_ACK_WAIT;
        end
      end

      MPH_ACK_WAIT: begin
        if (ack_own) begin
          phase_d = fenced_q ? MPH_FREE : MPH_REL_REQ;
        end
      end

      MPH_REL_REQ: begin
        if (tag_issue_i) begin
          phase_d = MPH_REL_WAIT;
        end
      end

      MPH_REL_WAIT: begin
        if (rel_done_i) begin
          phase_d = MPH_FREE;
        end
      end

      MPH_REFUSE: begin
        if (grant_issue_i) begin
          phase_d = MPH_ACK_WAIT;
        end
      end

      MPH_YIELD_SNOOP: begin
        if ((snoop_q == SNP_WANT) && snoop_issue_i) begin
          snoop_d = SNP_BUSY;
        end
        if (snoop_done_valid_i) begin
          snoop_d       = SNP_DONE;
          phase_d       = MPH_YIELD_WB;
          leave_mask_d  = leave_mask_q | snoop_mask_q;
          grant_d.dirty = grant_q.dirty || (snoop_done_has_data_i && snoop_done_dirty_i);
        end
      end

      MPH_YIELD_WB: begin
        if (grant_issue_i) begin
          phase_d = MPH_YIELD_REL;
        end
      end

      MPH_YIELD_REL: begin
        if (tag_issue_i) begin
          phase_d = MPH_YIELD_WAIT;
        end
      end

      MPH_YIELD_WAIT: begin
        if (rel_done_i) begin
          phase_d = MPH_PARKED;
          timer_d = TIMEOUT_W'(POLL_WAIT);
        end
      end

      // Unbound while another socket's request is active. The entries queued
      // behind it wait unbound too.
      MPH_PARKED: begin
        if (lookup_valid_i && !lookup_i.other) begin
          phase_d = MPH_ACQ_REQ;
        end else if (lookup_valid_i) begin
          timer_d = TIMEOUT_W'(POLL_WAIT);
        end else if (timer_q != '0) begin
          timer_d = timer_q - 1'b1;
        end else if (!lookup_want_q && !lookup_wait_q) begin
          lookup_want_d = 1'b1;
        end
      end

      default: begin
        phase_d = MPH_FREE;
      end
    endcase
  end

  // Timed waits that stand in for an event this unit does not receive
  assign backstop_o = ((phase_q == MPH_RETRY) && !evict_wait_q && (timer_q == '0))
                      || (((esc_q == ESC_MARKED) || (esc_q == ESC_RIDER)) && (poll_q == '0)
                          && !rsv_free_i[rsv_q])
                      || ((phase_q == MPH_PARKED) && !lookup_valid_i && (timer_q == '0)
                          && !lookup_want_q && !lookup_wait_q);

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= MPH_FREE;
      bcast_pending_q <= 1'b0;
      bcast_retry_q   <= 1'b0;
      snoop_q         <= SNP_IDLE;
      snoop_opcode_q  <= MSNP_SHARED;
      engine_wait_q   <= 1'b0;
      evict_wait_q    <= 1'b0;
      slot_wait_q     <= 1'b0;
      set_wait_q      <= 1'b0;
      woken_q         <= 1'b0;
      set_woken_q     <= 1'b0;
      fenced_q        <= 1'b0;
      timer_q         <= '0;
      attempts_q      <= '0;
      lookup_want_q   <= 1'b0;
      lookup_wait_q   <= 1'b0;
      query_wait_q    <= 1'b0;
      bcast_hold_q    <= 1'b0;
      first_acquire_q <= 1'b0;
      seeking_q       <= 1'b0;
      asking_q        <= 1'b0;
      kick_q          <= 1'b0;
      esc_q           <= ESC_NONE;
      poll_q          <= '0;
      yield_pending_q <= 1'b0;
    end else begin
      phase_q         <= phase_d;
      bcast_pending_q <= bcast_pending_d;
      bcast_retry_q   <= bcast_retry_d;
      snoop_q         <= snoop_d;
      snoop_opcode_q  <= snoop_opcode_d;
      engine_wait_q   <= engine_wait_d;
      evict_wait_q    <= evict_wait_d;
      slot_wait_q     <= slot_wait_d;
      set_wait_q      <= set_wait_d;
      woken_q         <= woken_d;
      set_woken_q     <= set_woken_d;
      fenced_q        <= fenced_d;
      timer_q         <= timer_d;
      attempts_q      <= attempts_d;
      lookup_want_q   <= lookup_want_d;
      lookup_wait_q   <= lookup_wait_d;
      query_wait_q    <= query_wait_d;
      bcast_hold_q    <= bcast_hold_d;
      first_acquire_q <= first_acquire_d;
      seeking_q       <= seeking_d;
      asking_q        <= asking_d;
      kick_q          <= kick_d;
      esc_q           <= esc_d;
      poll_q          <= poll_d;
      yield_pending_q <= yield_pending_d;
    end
  end

  // Request and collection fields
  always_ff @(posedge clk_i) begin
    if (alloc_i && (phase_q == MPH_FREE)) begin
      addr_q    <= alloc_addr_i;
      cluster_q <= alloc_cluster_i;
      txn_q     <= alloc_txn_i;
      kind_q    <= alloc_kind_i;
    end
    tokens_q       <= tokens_d;
    owner_q        <= owner_d;
    dirty_q        <= dirty_d;
    poison_q       <= poison_d;
    data_valid_q   <= data_valid_d;
    presence_q     <= presence_d;
    responsible_q  <= responsible_d;
    resp_valid_q   <= resp_valid_d;
    leave_mask_q   <= leave_mask_d;
    engine_q       <= engine_d;
    snoop_mask_q   <= snoop_mask_d;
    grant_q        <= grant_d;
    kick_payload_q <= kick_payload_d;
    rsv_q          <= rsv_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign want_tag_o = (phase_q == MPH_ACQ_REQ) || (phase_q == MPH_REL_REQ)
                      || (phase_q == MPH_YIELD_REL);
  assign tag_release_o = (phase_q == MPH_REL_REQ) || (phase_q == MPH_YIELD_REL);

  // Fields written back when the cluster has acknowledged, or on a yield. They
  // are read a cycle after the pick, when the phase has moved on.
  logic yield_release;

  assign yield_release = (phase_q == MPH_YIELD_REL) || (phase_q == MPH_YIELD_WAIT);

  always_comb begin
    release_fields_o.tokens = tokens_q;
    release_fields_o.owner  = owner_q;
    release_fields_o.dirty  = dirty_q;
    if (yield_release) begin
      // The requester's own copy stays as it is
      release_fields_o.presence = presence_live;
      if (yield_home) begin
        release_fields_o.tokens = tokens_q - 1'b1;
        release_fields_o.owner  = 1'b0;
        release_fields_o.dirty  = 1'b0;
      end
    end else if (write_kind) begin
      release_fields_o.presence = requester_bit;
    end else begin
      release_fields_o.presence = presence_live | requester_bit;
    end
    if (yield_release) begin
      release_fields_o.responsible = responsible_q;
      release_fields_o.resp_valid  = resp_live;
    end else if (grant_q.state != MST_SC) begin
      release_fields_o.responsible = cluster_q;
      release_fields_o.resp_valid  = 1'b1;
    end else begin
      release_fields_o.responsible = responsible_q;
      release_fields_o.resp_valid  = resp_live;
    end
  end

  // No broadcast goes out before the table has been asked about the line,
  // when the request is new and at each timeout
  assign want_bcast_o = (phase_q == MPH_ACTIVE) && bcast_pending_q && transient && !bcast_hold_q;
  assign bcast_write_o = write_kind;
  assign bcast_retry_o = bcast_retry_q;
  assign want_snoop_o = ((phase_q == MPH_ACTIVE) || (phase_q == MPH_YIELD_SNOOP))
                        && (snoop_q == SNP_WANT);
  assign snoop_opcode_o = snoop_opcode_q;
  assign snoop_presence_o = snoop_mask_q;
  assign want_grant_o = (phase_q == MPH_GRANT) || (phase_q == MPH_REFUSE)
                        || (phase_q == MPH_YIELD_WB);
  assign grant_o = grant_q;
  assign want_lookup_o = lookup_want_q && !lookup_wait_q && seeking;
  assign want_query_o = (esc_q == ESC_QUERY) && asking_q;
  assign want_kick_o = kick_q && seeking;
  assign kick_o = kick_payload_q;
  assign decide_o = (phase_q == MPH_ACTIVE) && complete;

  // An entry is not taken again while a table answer is still on its way
  assign busy_o = (phase_q != MPH_FREE) || lookup_wait_q || query_wait_q;
  assign busy_next_o = (phase_d != MPH_FREE) || lookup_wait_d || query_wait_d;
  assign accepting_o = (phase_q == MPH_ACTIVE);
  assign rel_wait_o = (phase_q == MPH_REL_WAIT) || (phase_q == MPH_YIELD_WAIT);
  assign yield_wait_o = (phase_q == MPH_YIELD_WAIT);
  assign addr_o = addr_q;
  assign attempts_o = attempts_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_alloc_free, alloc_i, phase_q == MPH_FREE, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_token_accepting, token_valid_i, phase_q == MPH_ACTIVE, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_token_count, token_valid_i, 32'(tokens_q) + 32'(token_i.tokens) <= NUM_TOKENS,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_acq_waiting, acq_valid_i, phase_q == MPH_ACQ_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rel_waiting, rel_done_i,
                 (phase_q == MPH_REL_WAIT) || (phase_q == MPH_YIELD_WAIT), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_done_expected, snoop_done_valid_i, snoop_q == SNP_BUSY, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_wake_queued, wake_i || head_i, phase_q == MPH_QUEUED, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_queued_asks_nothing, phase_q == MPH_QUEUED, !want_query_o && (esc_q != ESC_WAIT),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_evict_wake_waiting, evict_wake_i, (phase_q == MPH_RETRY) && evict_wait_q, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_evict_wait_retry, evict_wait_q, phase_q == MPH_RETRY, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_slot_wait_retry, slot_wait_q, phase_q == MPH_RETRY, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_set_wait_retry, set_wait_q, phase_q == MPH_RETRY, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tokens_range, phase_q == MPH_ACTIVE, 32'(tokens_q) <= NUM_TOKENS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_expected, lookup_valid_i, lookup_wait_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_query_expected, query_valid_i, query_wait_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_inherit_woken, inherit_i, wake_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_home_token, phase_q == MPH_YIELD_REL && yield_home, tokens_q != '0, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_no_bcast_persistent, bcast_issue_i, transient, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ack_wait_granted, phase_q == MPH_ACK_WAIT,
                 (grant_q.cluster == cluster_q) && (grant_q.txn == txn_q), clk_i, rst_ni)

endmodule
