// =============================================================================
// tsy_req_engine_pkg.sv : request engine entry states and decisions
// =============================================================================

package tsy_req_engine_pkg;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Transient requests take the entries below the persistent reserve
  localparam int unsigned RQE_TRANSIENT = RQE_ENTRIES - RQE_PERSIST_RSV;

  // Request sources, two sinks of every lane, sink major within a lane
  localparam int unsigned RQE_SOURCES = NUM_LANES * LANE_SINKS;
  localparam int unsigned RQE_SOURCE_W = 3;

  // Requests of one source waiting for their tag-array answer
  localparam int unsigned RQE_SLOTS = 16;
  localparam int unsigned RQE_SLOT_W = 4;

  // Intake queue of every token cache and home filter bank
  localparam int unsigned RQE_BANK_DEPTH = 4;

  // Deferred entries try their acquire again at this interval
  localparam int unsigned RQE_POLL_W = 8;

  // Forwarding entries that may wait on full home filter sets at once, and
  // the polls after which a waiting entry acquires again without a freed way
  localparam int unsigned RQE_SET_WAITS = 4;
  localparam int unsigned RQE_SET_POLLS_W = 2;

  // Forwarding acquires of local lines whose freed ways are recorded while
  // their answer is in flight
  localparam int unsigned RQE_SET_FLIGHTS = 8;

  // Table actions parked for a free forwarding entry, the recent actions
  // kept for kicks and new entries, and the width of their count
  localparam int unsigned RQE_PARKED = 4;
  localparam int unsigned RQE_HISTORY = 8;
  localparam int unsigned RQE_SEQ_W = 4;

  // New transient entries checked against the recent actions: remote, local
  localparam int unsigned RQE_BORN = 2;

  // Release of a local line whose answer is not waited for, a flag above
  // the entry in the tag-array id
  localparam int unsigned RQE_QUIET_BIT = RQE_IDX_W;

  // Requester ports of the entries, beside the banked intake ports
  localparam int unsigned RQE_TC_PORTS = 2;
  localparam int unsigned RQE_TC_ENGINE = 0;
  localparam int unsigned RQE_TC_FORWARD = 1;
  localparam int unsigned RQE_HF_PORTS = 1;
  localparam int unsigned RQE_HF_ENGINE = 0;

  // ===========================================================================
  // Indexes held inside their arrays
  // ===========================================================================

  // A read past the end of an array is x in simulation. These selects read
  // entry 0 there instead, so that every read is defined for the equivalence
  // proof, and leave an index inside the array as it is.
  function automatic logic [RQE_IDX_W-1:0] entry_held(logic [RQE_IDX_W-1:0] index);
    return (32'(index) < RQE_ENTRIES) ? index : '0;
  endfunction

  function automatic logic [RQE_SOURCE_W-1:0] source_held(logic [RQE_SOURCE_W-1:0] source);
    return (32'(source) < RQE_SOURCES) ? source : '0;
  endfunction

  // ===========================================================================
  // Entry states
  // ===========================================================================

  typedef enum logic [4:0] {
    RQE_FREE       = 5'd0,
    RQE_ACQ_REQ    = 5'd1,
    RQE_ACQ_WAIT   = 5'd2,
    RQE_DEFER      = 5'd3,
    RQE_YIELD_REQ  = 5'd4,
    RQE_READ_REQ   = 5'd5,
    RQE_READ_WAIT  = 5'd6,
    RQE_ACK_REQ    = 5'd7,
    RQE_SNOOP_REQ  = 5'd8,
    RQE_SNOOP_WAIT = 5'd9,
    RQE_SEND_REQ   = 5'd10,
    RQE_WLINE_REQ  = 5'd11,
    RQE_WDATA_REQ  = 5'd12,
    RQE_WACK_WAIT  = 5'd13,
    RQE_REL_REQ    = 5'd14,
    RQE_REL_WAIT   = 5'd15,
    RQE_DONE_REQ   = 5'd16,
    RQE_SET_WAIT   = 5'd17
  } tsy_rqe_state_e;

  // ===========================================================================
  // Intake and entry payloads
  // ===========================================================================

  // Request header fields kept while a lookup is answered
  typedef struct packed {
    logic                 write;
    logic [SOCKET_W-1:0]  src;
    logic [TAG_W-1:0]     tag;
    logic [RQE_SEQ_W-1:0] seq;
  } tsy_rqe_slot_t;

  // Request handed from the intake to a new entry
  typedef struct packed {
    logic                   local_line;
    logic                   forward;
    logic                   checked;
    logic                   write;
    logic [SOCKET_W-1:0]    src;
    logic [TAG_W-1:0]       tag;
    logic [LINE_ADDR_W-1:0] addr;
  } tsy_rqe_alloc_t;

  // Persistent request that a forwarding entry serves
  typedef struct packed {
    logic                active;
    logic [SOCKET_W-1:0] socket;
    logic [PSLOT_W-1:0]  slot;
    logic                write;
  } tsy_rqe_target_t;

  // Home filter set that a forwarding entry waits on
  typedef struct packed {
    logic                  valid;
    logic [TAG_BANK_W-1:0] bank;
    logic [TAG_SET_W-1:0]  set;
  } tsy_rqe_set_wait_t;

  // Transient entry allocated this cycle, with the action count at its lookup
  typedef struct packed {
    logic                   valid;
    logic [RQE_IDX_W-1:0]   index;
    logic [LINE_ADDR_W-1:0] addr;
    logic [RQE_SEQ_W-1:0]   seq;
  } tsy_rqe_born_t;

  // Outcome of the intake's persistent table check for one entry
  typedef struct packed {
    logic                 valid;
    logic [RQE_IDX_W-1:0] index;
    logic                 blocked;
  } tsy_rqe_check_t;

  // Tokens to send and how the line is reached. A forwarded owner token of
  // a shared line invalidates only the responsible copy.
  typedef struct packed {
    logic [TOKEN_W-1:0] tokens;
    logic               owner;
    logic               with_data;
    logic               unique_access;
    logic               invalidate;
  } tsy_rqe_plan_t;

  // Outcome of an acquire answer
  typedef struct packed {
    tsy_rqe_state_e next;
    tsy_agent_t     wait_agent;
    logic           again;
    tsy_rqe_plan_t  plan;
    tsy_tc_fields_t keep;
  } tsy_rqe_decision_t;

  // Answer of a tag array applied to one entry
  typedef struct packed {
    logic                 valid;
    logic [RQE_IDX_W-1:0] index;
    tsy_rqe_state_e       next;
    logic                 load;
    tsy_agent_t           wait_agent;
    logic                 again;
    tsy_rqe_plan_t        plan;
    tsy_tc_fields_t       keep;
    logic [TOKEN_W-1:0]   restore_tokens;
    logic                 restore_owner;
    logic                 no_victim;
  } tsy_rqe_answer_t;

  // Merged snoop answers applied to one entry
  typedef struct packed {
    logic                 valid;
    logic [RQE_IDX_W-1:0] index;
    logic                 success;
    tsy_tc_fields_t       keep;
    logic                 dirty;
    logic                 poison;
  } tsy_rqe_snooped_t;

  // Read data of the local home applied to one entry
  typedef struct packed {
    logic                 valid;
    logic [RQE_IDX_W-1:0] index;
    logic                 dirty;
    logic                 poison;
  } tsy_rqe_read_t;

  // Per-entry record beside the state
  typedef struct packed {
    logic                   local_line;
    logic                   forward;
    logic                   active;
    logic                   checked;
    logic                   blocked;
    logic                   again;
    logic                   write;
    logic [SOCKET_W-1:0]    src;
    logic [TAG_W-1:0]       tag;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TIMEOUT_W-1:0]   start;
    tsy_agent_t             wait_agent;
    tsy_rqe_plan_t          plan;
    tsy_tc_fields_t         keep;
    logic [TOKEN_W-1:0]     restore_tokens;
    logic                   restore_owner;
    logic                   cancelled;
    logic                   leaving;
    logic [CLUSTER_W-1:0]   leaving_cluster;
    logic                   dirty;
    logic                   poison;
    logic                   renew;
    tsy_rqe_target_t        renew_target;
  } tsy_rqe_entry_t;

  // ===========================================================================
  // Intake decisions on a lookup answer
  // ===========================================================================

  // A remote line is worth an entry when it is bound to another kind of
  // agent than an engine entry, or holds what the request asks for
  function automatic logic tc_lookup_takes(tsy_tag_status_e status, tsy_agent_kind_e kind,
                                           logic [TOKEN_W-1:0] tokens, logic owner, logic write);
    logic holds;
    holds = (tokens != '0) && (write || owner);
    if (status != TRS_OK) begin
      return 1'b0;
    end
    unique case (kind)
      AGK_ENGINE:            return 1'b0;
      AGK_TRACKER, AGK_PORT: return 1'b1;
      default:               return holds;
    endcase
  endfunction

  // ===========================================================================
  // Entry decisions on an acquire answer
  // ===========================================================================

  // Busy way. A transient request waits for a tracker or a port and drops
  // behind an engine entry. A forwarding entry never drops: it asks a
  // tracker to yield and waits for any other agent.
  function automatic tsy_rqe_decision_t busy_decision(tsy_agent_t agent, logic forward);
    tsy_rqe_decision_t decision;
    decision            = '0;
    decision.next       = RQE_DEFER;
    decision.wait_agent = agent;
    if (forward && (agent.kind == AGK_TRACKER)) begin
      decision.next = RQE_YIELD_REQ;
    end else if (!forward && (agent.kind == AGK_ENGINE)) begin
      decision.next = RQE_FREE;
    end
    return decision;
  endfunction

  // Tokens that a transient request takes by rules 1 and 2: one token with
  // the data for a read of a line with two or more, else every token
  function automatic tsy_rqe_plan_t transient_plan(logic [TOKEN_W-1:0] tokens, logic owner,
                                                   logic write);
    tsy_rqe_plan_t plan;
    plan = '0;
    if (!write && owner && (tokens >= TOKEN_W'(2))) begin
      plan.tokens    = TOKEN_W'(1);
      plan.with_data = 1'b1;
    end else if (owner || (write && (tokens != '0))) begin
      plan.tokens        = tokens;
      plan.owner         = owner;
      plan.with_data     = owner;
      plan.unique_access = 1'b1;
    end
    return plan;
  endfunction

  // A request that the persistent table check blocked does not wait for a
  // busy way
  function automatic tsy_rqe_decision_t unless_blocked(tsy_rqe_decision_t decision, logic blocked);
    tsy_rqe_decision_t result;
    result = decision;
    if (blocked && (decision.next == RQE_DEFER)) begin
      result.next = RQE_FREE;
    end
    return result;
  endfunction

  // Local line, section 5.2 of the microarchitecture. A request that the
  // persistent table check blocked takes nothing, like a cancelled one. The
  // tokens stay on the bound way until the release writes what is kept, so
  // the read goes out at once.
  function automatic tsy_rqe_decision_t hf_decide(tsy_tag_status_e status, tsy_agent_t agent,
                                                  tsy_hf_fields_t fields, logic write,
                                                  logic cancelled);
    tsy_rqe_decision_t decision;
    logic              bound;
    tsy_rqe_plan_t     plan;
    decision             = '0;
    decision.next        = RQE_FREE;
    decision.keep.tokens = fields.tokens;
    decision.keep.owner  = fields.owner;
    decision.keep.dirty  = fields.write_pending;
    bound                = (status == TRS_ACQUIRED) || (status == TRS_ALLOCATED);
    plan                 = transient_plan(fields.tokens, fields.owner, write);
    if (status == TRS_BUSY) begin
      decision = busy_decision(agent, 1'b0);
    end else if (bound) begin
      decision.next = RQE_REL_REQ;
      if (!fields.write_pending && !cancelled && (plan.tokens != '0)) begin
        decision.next        = RQE_READ_REQ;
        decision.plan        = plan;
        decision.keep.tokens = fields.tokens - plan.tokens;
        decision.keep.owner  = fields.owner && !plan.owner;
      end
    end
    return decision;
  endfunction

  // Remote line, section 5.1 of the microarchitecture. A pending way that
  // was allocated here has empty fields, so its release frees it.
  function automatic tsy_rqe_decision_t tc_decide(tsy_tag_status_e status, tsy_agent_t agent,
                                                  tsy_tc_fields_t fields, logic write);
    tsy_rqe_decision_t decision;
    logic              bound;
    tsy_rqe_plan_t     plan;
    decision      = '0;
    decision.next = RQE_FREE;
    decision.keep = fields;
    bound         = (status == TRS_ACQUIRED) || (status == TRS_ALLOCATED);
    plan          = transient_plan(fields.tokens, fields.owner, write);
    if (status == TRS_BUSY) begin
      decision = busy_decision(agent, 1'b0);
    end else if (bound) begin
      decision.next = RQE_REL_REQ;
      // Data comes only from the responsible copy
      if ((status == TRS_ACQUIRED) && (plan.tokens != '0)
          && (!plan.with_data || fields.resp_valid)) begin
        decision.next = RQE_SNOOP_REQ;
        decision.plan = plan;
      end
    end
    return decision;
  endfunction

  // ===========================================================================
  // Forwarding decisions on an acquire answer
  // ===========================================================================

  // Local line under another socket's persistent request
  function automatic tsy_rqe_decision_t hf_forward(tsy_tag_status_e status, tsy_agent_t agent,
                                                   tsy_hf_fields_t fields, logic active,
                                                   logic write);
    tsy_rqe_decision_t decision;
    decision = hf_decide(status, agent, fields, 1'b1, !active);
    unique case (status)
      TRS_BUSY: begin
        decision = busy_decision(agent, 1'b1);
      end

      // All eight tokens are home but no way can hold the line yet. The
      // entry waits on the set until a way is freed.
      TRS_SET_FULL, TRS_SET_BUSY: begin
        decision      = '0;
        decision.next = active ? RQE_SET_WAIT : RQE_FREE;
      end

      TRS_ACQUIRED, TRS_ALLOCATED: begin
        decision.again = active && fields.write_pending;
        if (active && !write && !fields.write_pending) begin
          decision.plan = '0;
          decision.keep.tokens = fields.tokens;
          decision.keep.owner = fields.owner;
          decision.next = RQE_REL_REQ;
          if (fields.owner) begin
            decision.next               = RQE_READ_REQ;
            decision.plan.tokens        = TOKEN_W'(1);
            decision.plan.owner         = 1'b1;
            decision.plan.with_data     = 1'b1;
            decision.plan.unique_access = (fields.tokens == TOKEN_W'(1));
            decision.keep.tokens        = fields.tokens - TOKEN_W'(1);
            decision.keep.owner         = 1'b0;
          end
        end
      end

      default: begin
      end
    endcase
    return decision;
  endfunction

  // Remote line under another socket's persistent request. A read takes
  // only the owner token unless no cluster copy would remain.
  function automatic tsy_rqe_decision_t tc_forward(tsy_tag_status_e status, tsy_agent_t agent,
                                                   tsy_tc_fields_t fields, logic active,
                                                   logic write);
    tsy_rqe_decision_t                    decision;
    logic              [NUM_CLUSTERS-1:0] others;
    others                     = fields.presence;
    others[fields.responsible] = 1'b0;
    decision                   = tc_decide(status, agent, fields, 1'b1);
    if (status == TRS_BUSY) begin
      decision = busy_decision(agent, 1'b1);
    end else if ((status == TRS_ACQUIRED) && active && fields.owner && !fields.resp_valid) begin
      // The responsible copy is being written back and no data can go yet.
      // The entry defers after its release and decides again.
      decision.next  = RQE_REL_REQ;
      decision.plan  = '0;
      decision.again = 1'b1;
    end else if ((status == TRS_ACQUIRED) && !active) begin
      decision.next = RQE_REL_REQ;
      decision.plan = '0;
    end else if ((status == TRS_ACQUIRED) && !write) begin
      decision.next = RQE_REL_REQ;
      decision.plan = '0;
      if (fields.owner && fields.resp_valid) begin
        decision.next           = RQE_SNOOP_REQ;
        decision.plan.owner     = 1'b1;
        decision.plan.with_data = 1'b1;
        if ((fields.tokens == TOKEN_W'(1)) || (others == '0)) begin
          decision.plan.tokens        = fields.tokens;
          decision.plan.unique_access = 1'b1;
        end else begin
          decision.plan.tokens     = TOKEN_W'(1);
          decision.plan.invalidate = 1'b1;
        end
      end
    end
    return decision;
  endfunction

  // Answer that loads a decision into the entry it names
  function automatic tsy_rqe_answer_t decided_answer(logic valid, logic [RQE_IDX_W-1:0] index,
                                                     tsy_rqe_decision_t decision);
    tsy_rqe_answer_t answer;
    answer            = '0;
    answer.valid      = valid;
    answer.index      = index;
    answer.next       = decision.next;
    answer.load       = 1'b1;
    answer.wait_agent = decision.wait_agent;
    answer.again      = decision.again;
    answer.plan       = decision.plan;
    answer.keep       = decision.keep;
    return answer;
  endfunction

  // Clusters a snoop goes to: the responsible copy for a shared snoop
  function automatic logic [NUM_CLUSTERS-1:0] snoop_targets(logic [NUM_CLUSTERS-1:0] presence,
                                                            logic [CLUSTER_W-1:0] responsible,
                                                            logic resp_valid, logic unique_access);
    logic [NUM_CLUSTERS-1:0] targets;
    targets = '0;
    if (unique_access) begin
      targets = presence;
    end else begin
      targets[responsible] = resp_valid;
    end
    return targets;
  endfunction

endpackage
