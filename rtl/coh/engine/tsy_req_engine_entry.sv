// =============================================================================
// tsy_req_engine_entry.sv : one request engine entry
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_entry
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry number, tied at the instance so that every entry shares one body
    input logic [RQE_IDX_W-1:0] index_i,

    input logic [TIMEOUT_W-1:0] now_i,
    input logic                 poll_i,
    // Wake of this entry's set wait slot, read in RQE_SET_WAIT only
    input logic                 set_wake_i,
    input logic [TIMEOUT_W-1:0] req_timeout_i,

    input logic           alloc_i,
    input tsy_rqe_alloc_t alloc_data_i,

    // Streams that took this entry's request
    input logic tag_taken_i,
    input logic mesh_req_taken_i,
    input logic ack_taken_i,
    input logic snoop_taken_i,
    input logic data_taken_i,
    input logic done_taken_i,
    input logic yield_taken_i,

    // Answers, each for the entry it names
    input tsy_rqe_answer_t                  tc_answer_i,
    input tsy_rqe_answer_t                  forward_answer_i,
    input tsy_rqe_answer_t                  hf_answer_i,
    // The agent that a home filter answer names pulsed done this cycle
    input logic                             hf_agent_done_i,
    input tsy_rqe_answer_t                  acquire_answer_i,
    input tsy_rqe_snooped_t                 snooped_i,
    input tsy_rqe_read_t                    read_i,
    input logic                             write_ack_valid_i,
    input logic             [RQE_IDX_W-1:0] write_ack_index_i,
    input logic                             cancel_valid_i,
    input logic             [RQE_IDX_W-1:0] cancel_index_i,

    // Persistent table check of a local request, and a later action that
    // replaces the request this forwarding entry serves
    input tsy_rqe_check_t  [RQE_SOURCES-1:0] check_i,
    input tsy_rqe_check_t  [   RQE_BORN-1:0] late_i,
    input logic                              merge_i,
    input tsy_rqe_target_t                   merge_target_i,

    // Line that a persistent request now holds, and any accepted action
    input logic                   persist_valid_i,
    input logic                   update_valid_i,
    input logic [LINE_ADDR_W-1:0] persist_addr_i,
    input tsy_rqe_target_t        update_target_i,

    // Agents that released their line
    input logic [          1:0]                tracker_done_valid_i,
    input logic [          1:0][TRK_IDX_W-1:0] tracker_done_entry_i,
    input logic                                engine_done_valid_i,
    input logic [RQE_IDX_W-1:0]                engine_done_entry_i,

    // The data stage holds this entry's packet
    input logic data_held_i,

    output tsy_rqe_state_e state_o,
    output tsy_rqe_entry_t entry_o
);

  tsy_rqe_state_e                  state_d;
  tsy_rqe_state_e                  state_q;
  tsy_rqe_entry_t                  entry_d;
  tsy_rqe_entry_t                  entry_q;

  logic                            tc_hit;
  logic                            forward_hit;
  logic                            check_hit;
  logic                            persist_hit;
  logic                            update_line;
  logic                            update_early;
  logic                            update_hit;
  logic                            follow;
  logic                            check_blocked;
  logic                            hf_hit;
  logic                            acquire_hit;
  logic                            answer_hit;
  tsy_rqe_answer_t                 answer;
  logic                            snooped_hit;
  logic                            read_hit;
  logic                            write_ack_hit;
  logic                            cancel_hit;
  logic                            agent_wake;
  logic                            expired;
  logic            [TIMEOUT_W-1:0] waited;
  tsy_rqe_state_e                  after_data;

  // ===========================================================================
  // Events for this entry
  // ===========================================================================

  assign tc_hit        = tc_answer_i.valid && (tc_answer_i.index == index_i);
  assign forward_hit   = forward_answer_i.valid && (forward_answer_i.index == index_i);
  assign hf_hit        = hf_answer_i.valid && (hf_answer_i.index == index_i);
  assign acquire_hit   = acquire_answer_i.valid && (acquire_answer_i.index == index_i);
  assign answer_hit    = tc_hit || forward_hit || hf_hit || acquire_hit;
  assign snooped_hit   = snooped_i.valid && (snooped_i.index == index_i);
  assign read_hit      = read_i.valid && (read_i.index == index_i);
  assign write_ack_hit = write_ack_valid_i && (write_ack_index_i == index_i);
  assign cancel_hit    = cancel_valid_i && (cancel_index_i == index_i);

  // Two answers never name one entry in a cycle. The order below still
  // decides such a cycle, so that the select is defined for the proof.
  always_comb begin
    if (acquire_hit) begin
      answer = acquire_answer_i;
    end else if (hf_hit) begin
      answer = hf_answer_i;
    end else if (forward_hit) begin
      answer = forward_answer_i;
    end else begin
      answer = tc_answer_i;
    end
  end

  always_comb begin
    check_hit     = 1'b0;
    check_blocked = 1'b0;
    for (int source = 0; source < RQE_SOURCES; source++) begin
      if (check_i[source].valid && (check_i[source].index == index_i)) begin
        check_hit     = 1'b1;
        check_blocked = check_i[source].blocked;
      end
    end
  end

  // An activation of the line passed before the entry was allocated
  logic late_hit;

  always_comb begin
    late_hit = 1'b0;
    for (int b = 0; b < RQE_BORN; b++) begin
      if (late_i[b].valid && late_i[b].blocked && (late_i[b].index == index_i)) begin
        late_hit = 1'b1;
      end
    end
  end

  // Deferred behind a tracker or an engine entry until it pulses done, until
  // an action or kick for the line is merged in, or the next poll
  always_comb begin
    agent_wake = poll_i;
    if (entry_q.wait_agent.kind == AGK_TRACKER) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (tracker_done_valid_i[lane]
            && (tracker_done_entry_i[lane] == TRK_IDX_W'(entry_q.wait_agent.index))) begin
          agent_wake = 1'b1;
        end
      end
    end
    if ((entry_q.wait_agent.kind == AGK_ENGINE) && engine_done_valid_i
        && (engine_done_entry_i == RQE_IDX_W'(entry_q.wait_agent.index))) begin
      agent_wake = 1'b1;
    end
  end

  // A transient request still waiting for the line is ignored once a
  // persistent request holds it (rule 3)
  assign persist_hit = persist_valid_i && !entry_q.forward && (entry_q.addr == persist_addr_i)
                       && ((state_q == RQE_DEFER) || (state_q == RQE_ACQ_REQ)
                       || (state_q == RQE_ACQ_WAIT));

  // A forwarding entry takes every later action of its line. One that has
  // not yet sent its acquire applies it at once, and a deferred one also
  // tries again at once. Past the acquire the action is kept until the
  // entry would defer, so the entry never waits for the table to send it
  // again. A transient entry past its acquire keeps the action too.
  assign update_line = update_valid_i && (state_q != RQE_FREE) && (entry_q.addr == persist_addr_i);
  assign update_early = (state_q == RQE_DEFER) || (state_q == RQE_ACQ_REQ)
                        || (state_q == RQE_YIELD_REQ) || (state_q == RQE_SET_WAIT);
  assign update_hit   = update_line && entry_q.forward && update_early;

  // The answer goes to the request that is active when the data stage takes
  // the packet, not to the one it was decided for, because a local snoop or
  // read can outlast that request. The held packet no longer changes.
  assign follow = entry_q.renew && entry_q.renew_target.active && !data_held_i
                  && ((state_q == RQE_SNOOP_REQ) || (state_q == RQE_SNOOP_WAIT)
                  || (state_q == RQE_READ_REQ) || (state_q == RQE_READ_WAIT)
                  || (state_q == RQE_ACK_REQ) || (state_q == RQE_SEND_REQ));

  // Forwarding entries never time out
  assign waited = now_i - entry_q.start;
  assign expired = !entry_q.forward && (waited >= req_timeout_i);

  // A cancelled entry writes dirty data home before it restores the tokens
  assign after_data = !entry_q.cancelled ? RQE_SEND_REQ
                    : entry_q.dirty ? RQE_WLINE_REQ : RQE_REL_REQ;

  // The persistent request that a forwarding entry serves
  function automatic tsy_rqe_entry_t retarget(tsy_rqe_entry_t entry, tsy_rqe_target_t target);
    tsy_rqe_entry_t result;
    result        = entry;
    result.renew  = 1'b0;
    result.active = target.active;
    result.src    = target.socket;
    result.tag    = TAG_W'(target.slot);
    result.write  = target.write;
    return result;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    entry_d = entry_q;

    unique case (state_q)
      RQE_FREE: begin
        // The intake sends the acquire of a local transient request itself
        if (alloc_i) begin
          state_d = (alloc_data_i.local_line && !alloc_data_i.forward) ? RQE_ACQ_WAIT : RQE_ACQ_REQ;
          entry_d = '0;
          entry_d.local_line = alloc_data_i.local_line;
          entry_d.forward = alloc_data_i.forward;
          entry_d.active = alloc_data_i.forward;
          entry_d.checked = alloc_data_i.checked;
          entry_d.write = alloc_data_i.write;
          entry_d.src = alloc_data_i.src;
          entry_d.tag = alloc_data_i.tag;
          entry_d.addr = alloc_data_i.addr;
          entry_d.start = now_i;
        end
      end
      RQE_ACQ_REQ: begin
        if (tag_taken_i) begin
          state_d = RQE_ACQ_WAIT;
        end
      end
      RQE_DEFER: begin
        if (expired || entry_q.blocked) begin
          state_d = RQE_FREE;
        end else if (agent_wake || merge_i || update_hit) begin
          state_d = RQE_ACQ_REQ;
        end
      end
      RQE_YIELD_REQ: begin
        if (yield_taken_i) begin
          state_d = RQE_DEFER;
        end
      end
      // Only a freed way or the backstop wakes a waiting entry. An acquire
      // on a later action would meet the set full again and name another
      // victim.
      RQE_SET_WAIT: begin
        if (set_wake_i) begin
          state_d = RQE_ACQ_REQ;
        end
      end
      RQE_READ_REQ, RQE_WLINE_REQ: begin
        if (mesh_req_taken_i) begin
          state_d = (state_q == RQE_READ_REQ) ? RQE_READ_WAIT : RQE_WDATA_REQ;
        end
      end
      RQE_READ_WAIT: begin
        if (read_hit) begin
          state_d        = RQE_ACK_REQ;
          entry_d.dirty  = read_i.dirty;
          entry_d.poison = read_i.poison;
        end
      end
      RQE_ACK_REQ: begin
        if (ack_taken_i) begin
          state_d = after_data;
        end
      end
      RQE_SNOOP_REQ: begin
        if (snoop_taken_i) begin
          state_d = RQE_SNOOP_WAIT;
        end
      end
      RQE_SNOOP_WAIT: begin
        if (snooped_hit) begin
          state_d        = snooped_i.success ? RQE_SEND_REQ : RQE_REL_REQ;
          entry_d.again  = entry_q.forward && entry_q.active && !snooped_i.success;
          if (entry_q.forward && !snooped_i.success) begin
            entry_d.leaving         = 1'b1;
            entry_d.leaving_cluster = entry_q.keep.responsible;
          end
          entry_d.keep   = snooped_i.keep;
          entry_d.dirty  = snooped_i.dirty;
          entry_d.poison = snooped_i.poison;
        end
      end
      RQE_SEND_REQ: begin
        if (data_taken_i) begin
          state_d = RQE_REL_REQ;
        end else if (entry_q.cancelled) begin
          state_d = after_data;
        end
      end
      RQE_WDATA_REQ: begin
        if (data_taken_i) begin
          state_d = RQE_WACK_WAIT;
        end
      end
      RQE_WACK_WAIT: begin
        if (write_ack_hit) begin
          state_d = RQE_REL_REQ;
        end
      end
      // A transient entry of a local line is done once its release has
      // entered the bank. Only forwarding entries wait on its done pulse for
      // the line, and they acquire on the same port behind the release.
      RQE_REL_REQ: begin
        if (tag_taken_i) begin
          state_d = (entry_q.local_line && !entry_q.forward) ? RQE_DONE_REQ : RQE_REL_WAIT;
        end
      end
      RQE_DONE_REQ: begin
        if (done_taken_i) begin
          state_d = !entry_q.again ? RQE_FREE : entry_q.renew ? RQE_ACQ_REQ : RQE_DEFER;
        end
      end
      RQE_ACQ_WAIT, RQE_REL_WAIT: begin
        if (answer_hit) begin
          state_d = answer.next;
        end
        // A home filter answer is applied a cycle after its decision, so a
        // done pulse of its agent in that cycle is taken as a deferred
        // entry would take it
        if (hf_hit && (answer.next == RQE_DEFER) && hf_agent_done_i && !expired
            && !entry_q.blocked) begin
          state_d = RQE_ACQ_REQ;
        end
        if (answer_hit && answer.load) begin
          entry_d.wait_agent     = answer.wait_agent;
          entry_d.again          = answer.again;
          entry_d.plan           = answer.plan;
          entry_d.keep           = answer.keep;
          entry_d.restore_tokens = answer.restore_tokens;
          entry_d.restore_owner  = answer.restore_owner;
        end
      end
      default: begin
      end
    endcase

    if (cancel_hit) begin
      entry_d.cancelled = 1'b1;
    end
    if (check_hit) begin
      entry_d.checked = 1'b1;
      entry_d.blocked = entry_q.blocked || check_blocked;
    end
    if (persist_hit || late_hit) begin
      entry_d.blocked = 1'b1;
    end
    if (update_line && !update_early) begin
      entry_d.renew        = 1'b1;
      entry_d.renew_target = update_target_i;
    end
    if (follow) begin
      entry_d.src = entry_q.renew_target.socket;
      entry_d.tag = TAG_W'(entry_q.renew_target.slot);
    end
    if ((state_q == RQE_DONE_REQ) && done_taken_i && entry_q.again && entry_q.renew) begin
      entry_d = retarget(entry_d, entry_q.renew_target);
    end
    if (update_hit) begin
      entry_d = retarget(entry_d, update_target_i);
    end
    if (merge_i) begin
      entry_d = retarget(entry_d, merge_target_i);
    end

    // A waiting entry holds nothing, so it is freed once no other socket's
    // request is active
    if ((state_q == RQE_SET_WAIT) && (update_hit || merge_i) && !entry_d.active) begin
      state_d = RQE_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RQE_FREE;
    end else begin
      state_q <= state_d;
    end
  end

  // Record, qualified by the state
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign state_o = state_q;
  assign entry_o = entry_q;

  logic unused_answer_tag;

  assign unused_answer_tag = ^{answer.valid, answer.index, answer.no_victim};

  `TSY_ASSERT_IF(a_one_answer, answer_hit, $onehot({tc_hit, forward_hit, hf_hit, acquire_hit}),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_checked_before_answer, acquire_hit, entry_q.checked, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_check_once, check_hit, !entry_q.checked && (state_q == RQE_ACQ_WAIT), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(
      a_merge_before_decision, merge_i,
      entry_q.forward && ((state_q == RQE_ACQ_REQ) || (state_q == RQE_DEFER)
                          || (state_q == RQE_YIELD_REQ) || (state_q == RQE_SET_WAIT)),
      clk_i, rst_ni)
  `TSY_ASSERT_IF(a_late_transient, late_hit,
                 !entry_q.forward && ((state_q == RQE_ACQ_REQ) || (state_q == RQE_ACQ_WAIT)),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_forward_never_cancelled, cancel_hit, !entry_q.forward, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_answer_when_waiting, answer_hit,
                 (state_q == RQE_ACQ_WAIT) || (state_q == RQE_REL_WAIT), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_read_when_waiting, read_hit, state_q == RQE_READ_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snooped_when_waiting, snooped_hit, state_q == RQE_SNOOP_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_write_ack_when_waiting, write_ack_hit, state_q == RQE_WACK_WAIT, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_free, alloc_i, state_q == RQE_FREE, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_set_wait_forward, state_q == RQE_SET_WAIT,
                 entry_q.forward && entry_q.local_line && entry_q.active, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_held_target, data_held_i && !data_taken_i,
                 ##1 (entry_q.src == $past(entry_q.src)) && (entry_q.tag == $past(entry_q.tag)),
                 clk_i, rst_ni)
  `TSY_COVER(c_follow, follow && (entry_q.src != entry_q.renew_target.socket), clk_i, rst_ni)

endmodule
