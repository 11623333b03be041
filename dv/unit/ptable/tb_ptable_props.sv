// =============================================================================
// tb_ptable_props.sv : persistent-table properties against a shadow table
// =============================================================================

// Bound into tsy_ptable. The shadow table is written at every accepted update
// from the rules of the table alone. Each property is stated twice: as
// concurrent SVA for the simulators, and under FORMAL as a clocked assertion
// of one expression, the form the proof tool takes. Rules of the environment
// are assumed in the proof and asserted in simulation.

module tb_ptable_props
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
#(
    parameter int unsigned SOCKETS_USED = NUM_SOCKETS,
    parameter int unsigned INJECT_SLOTS = 8,
    parameter int unsigned LOOKUPS_CHECKED = PT_LOOKUPS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,

    input logic     persist_valid_i,
    input logic     persist_ready_o,
    input tsy_pkt_t persist_pkt_i,

    input logic                   miss_valid_i,
    input logic                   miss_ready_o,
    input logic                   miss_deactivate_i,
    input logic [    PSLOT_W-1:0] miss_slot_i,
    input logic                   miss_write_i,
    input logic [LINE_ADDR_W-1:0] miss_addr_i,

    input logic                   recall_valid_i,
    input logic                   recall_ready_o,
    input logic                   recall_deactivate_i,
    input logic [LINE_ADDR_W-1:0] recall_addr_i,

    input logic [PT_LOOKUPS-1:0]                  lookup_valid_i,
    input logic [PT_LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr_i,
    input logic [PT_LOOKUPS-1:0]                  lookup_result_valid_o,
    input logic [PT_LOOKUPS-1:0]                  lookup_active_o,
    input logic [PT_LOOKUPS-1:0][   SOCKET_W-1:0] lookup_socket_o,
    input logic [PT_LOOKUPS-1:0][    PSLOT_W-1:0] lookup_slot_o,
    input logic [PT_LOOKUPS-1:0]                  lookup_write_o,

    input logic                   query_valid_i,
    input logic [LINE_ADDR_W-1:0] query_addr_i,
    input logic                   query_result_valid_o,
    input logic                   query_marked_o,

    input logic     inject_valid_o,
    input logic     inject_ready_i,
    input tsy_pkt_t inject_pkt_o,

    // Table internals
    input tsy_ptable_vec_t    valid_q,
    input tsy_ptable_vec_t    marked_q,
    input tsy_ptable_vec_t    write_q,
    input tsy_ptable_addr_t   addr_q,
    input tsy_ptable_vec_t    active_q,
    input logic               action_push,
    input tsy_ptable_action_t action_new
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned INJECT_IDX_W = $clog2(INJECT_SLOTS);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // Active entry of a line as the table reports it
  typedef struct packed {
    logic                found;
    logic [SOCKET_W-1:0] socket;
    logic [PSLOT_W-1:0]  slot;
    logic                write;
  } pick_t;

  // Own broadcast as accepted
  typedef struct packed {
    logic               deactivate;
    logic [PSLOT_W-1:0] slot;
    logic               write;
    line_t              addr;
  } own_msg_t;

  // ===========================================================================
  // Shadow table
  // ===========================================================================

  tsy_ptable_vec_t  shadow_valid_q;
  tsy_ptable_vec_t  shadow_marked_q;
  tsy_ptable_vec_t  shadow_write_q;
  tsy_ptable_addr_t shadow_addr_q;
  tsy_ptable_vec_t  shadow_valid_d;
  tsy_ptable_vec_t  shadow_marked_d;
  tsy_ptable_vec_t  shadow_write_d;
  tsy_ptable_addr_t shadow_addr_d;

  // Lowest socket, then lowest slot, among the valid entries of a line
  function automatic pick_t pick_line(tsy_ptable_vec_t valid, tsy_ptable_vec_t write,
                                      tsy_ptable_addr_t addr, line_t line);
    pick_t result;
    result = '0;
    for (int s = SOCKETS_USED - 1; s >= 0; s--) begin
      for (int k = PT_ENTRIES - 1; k >= 0; k--) begin
        if (valid[s][k] && addr[s][k] == line) begin
          result = '{found: 1'b1, socket: SOCKET_W'(s), slot: PSLOT_W'(k), write: write[s][k]};
        end
      end
    end
    return result;
  endfunction

  function automatic logic line_marked(tsy_ptable_vec_t valid, tsy_ptable_vec_t marked,
                                       tsy_ptable_addr_t addr, line_t line);
    logic result;
    result = 1'b0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        result |= valid[s][k] && marked[s][k] && addr[s][k] == line;
      end
    end
    return result;
  endfunction

  // Miss slots of one socket, the recall entry left out: a recall may share
  // its line with a miss of the same socket
  function automatic logic socket_holds(tsy_ptable_vec_t valid, tsy_ptable_addr_t addr,
                                        logic [SOCKET_W-1:0] socket, line_t line);
    logic result;
    result = 1'b0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_SLOTS; k++) begin
        result |= (socket == SOCKET_W'(s)) && valid[s][k] && addr[s][k] == line;
      end
    end
    return result;
  endfunction

  function automatic tsy_ptable_vec_t entry_mask(logic [SOCKET_W-1:0] socket,
                                                 logic [PSLOT_W-1:0] slot);
    tsy_ptable_vec_t result;
    result = '0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        result[s][k] = (socket == SOCKET_W'(s)) && (slot == PSLOT_W'(k));
      end
    end
    return result;
  endfunction

  function automatic line_t entry_line(tsy_ptable_vec_t select, tsy_ptable_addr_t addr);
    line_t result;
    result = '0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (select[s][k]) begin
          result |= addr[s][k];
        end
      end
    end
    return result;
  endfunction

  // Active entries of every line: valid, with no valid entry ahead on its line
  function automatic tsy_ptable_vec_t active_set(tsy_ptable_vec_t valid, tsy_ptable_addr_t addr);
    tsy_ptable_vec_t result;
    result = '0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        result[s][k] = valid[s][k];
        for (int t = 0; t < SOCKETS_USED; t++) begin
          for (int j = 0; j < PT_ENTRIES; j++) begin
            if ((t * PT_ENTRIES + j) < (s * PT_ENTRIES + k) && valid[t][j]
                && addr[t][j] == addr[s][k]) begin
              result[s][k] = 1'b0;
            end
          end
        end
      end
    end
    return result;
  endfunction

  // Accepted update
  logic            take_persist;
  logic            take_miss;
  logic            take_recall;
  logic            update_valid;
  logic            update_deactivate;
  logic            update_own;
  logic [SOCKET_W-1:0] update_socket;
  logic [ PSLOT_W-1:0] update_slot;
  logic            update_write;
  line_t           update_line;
  tsy_ptable_vec_t update_select;
  tsy_ptable_vec_t update_same_line;

  assign take_persist = persist_valid_i && persist_ready_o;
  assign take_miss    = miss_valid_i && miss_ready_o;
  assign take_recall  = recall_valid_i && recall_ready_o;
  assign update_valid = take_persist || take_miss || take_recall;

  always_comb begin
    update_own        = 1'b1;
    update_socket     = socket_id_i;
    update_deactivate = miss_deactivate_i;
    update_slot       = miss_slot_i;
    update_write      = miss_write_i;
    update_line       = miss_addr_i;
    if (take_persist) begin
      update_own        = 1'b0;
      update_socket     = persist_pkt_i.hdr.src;
      update_deactivate = persist_pkt_i.hdr.opcode == OP_PDEACT;
      update_slot       = persist_pkt_i.hdr.pslot;
      update_write      = persist_pkt_i.hdr.pwrite;
      update_line       = persist_pkt_i.hdr.addr;
    end else if (take_recall) begin
      update_deactivate = recall_deactivate_i;
      update_slot       = PSLOT_W'(PT_RECALL_SLOT);
      update_write      = 1'b1;
      update_line       = recall_addr_i;
    end
    update_select = entry_mask(update_socket, update_slot);

    // A deactivate takes the line and kind of its entry
    if (update_deactivate) begin
      update_line  = entry_line(update_select, shadow_addr_q);
      update_write = |(update_select & shadow_write_q);
    end

    update_same_line = '0;
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        update_same_line[s][k] = shadow_valid_q[s][k] && shadow_addr_q[s][k] == update_line;
      end
    end
  end

  always_comb begin
    shadow_valid_d  = shadow_valid_q;
    shadow_marked_d = shadow_marked_q;
    shadow_write_d  = shadow_write_q;
    shadow_addr_d   = shadow_addr_q;
    if (update_valid && update_deactivate) begin
      shadow_valid_d  = shadow_valid_q & ~update_select;
      shadow_marked_d = (shadow_marked_q | update_same_line) & ~update_select;
    end else if (update_valid) begin
      shadow_valid_d  = shadow_valid_q | update_select;
      shadow_marked_d = shadow_marked_q & ~update_select;
      for (int s = 0; s < SOCKETS_USED; s++) begin
        for (int k = 0; k < PT_ENTRIES; k++) begin
          if (update_select[s][k]) begin
            shadow_write_d[s][k] = update_write;
            shadow_addr_d[s][k]  = update_line;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q  <= '0;
      shadow_marked_q <= '0;
      shadow_write_q  <= '0;
      shadow_addr_q   <= '0;
    end else begin
      shadow_valid_q  <= shadow_valid_d;
      shadow_marked_q <= shadow_marked_d;
      shadow_write_q  <= shadow_write_d;
      shadow_addr_q   <= shadow_addr_d;
    end
  end

  // ===========================================================================
  // Expected results at the table's stages
  // ===========================================================================

  // The table is written one cycle after an update is accepted, and the
  // active set and the forwarding action follow one cycle later.
  tsy_ptable_vec_t  valid_late_q;
  tsy_ptable_vec_t  marked_late_q;
  tsy_ptable_vec_t  write_late_q;
  tsy_ptable_addr_t addr_late_q;
  tsy_ptable_vec_t  active_late_q;

  logic  [1:0] update_late_q;
  line_t [1:0] update_line_q;
  pick_t [1:0] update_old_q;
  pick_t [1:0] update_new_q;

  pick_t update_old;
  pick_t update_new;
  pick_t resend_expected;

  assign update_old      = pick_line(shadow_valid_q, shadow_write_q, shadow_addr_q, update_line);
  assign update_new      = pick_line(shadow_valid_d, shadow_write_d, shadow_addr_d, update_line);
  assign resend_expected = pick_line(valid_late_q, write_late_q, addr_late_q, action_new.addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_late_q  <= '0;
      marked_late_q <= '0;
      write_late_q  <= '0;
      addr_late_q   <= '0;
      active_late_q <= '0;
      update_late_q <= '0;
      update_line_q <= '0;
      update_old_q  <= '0;
      update_new_q  <= '0;
    end else begin
      valid_late_q  <= shadow_valid_q;
      marked_late_q <= shadow_marked_q;
      write_late_q  <= shadow_write_q;
      addr_late_q   <= shadow_addr_q;
      active_late_q <= active_set(valid_late_q, addr_late_q);
      update_late_q <= {update_late_q[0], update_valid};
      update_line_q <= {update_line_q[0], update_line};
      update_old_q  <= {update_old_q[0], update_old};
      update_new_q  <= {update_new_q[0], update_new};
    end
  end

  // Lines and kinds are compared only where the entry is valid. Entries of
  // sockets past SOCKETS_USED are never valid in the shadow, so the compare of
  // the valid bits covers them.
  logic table_matches;

  always_comb begin
    table_matches = (valid_q == valid_late_q);
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (valid_late_q[s][k]) begin
          table_matches &= (addr_q[s][k] == addr_late_q[s][k])
                           && (write_q[s][k] == write_late_q[s][k]);
        end
      end
    end
  end

  // No two active entries on one line, and none of a socket that never sends
  logic active_unique;

  always_comb begin
    active_unique = 1'b1;
    for (int s = SOCKETS_USED; s < NUM_SOCKETS; s++) begin
      active_unique &= (active_q[s] == '0);
    end
    for (int s = 0; s < SOCKETS_USED; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        for (int t = 0; t < SOCKETS_USED; t++) begin
          for (int j = 0; j < PT_ENTRIES; j++) begin
            if ((t * PT_ENTRIES + j) < (s * PT_ENTRIES + k) && active_q[s][k] && active_q[t][j]
                && addr_q[s][k] == addr_q[t][j]) begin
              active_unique = 1'b0;
            end
          end
        end
      end
    end
  end

  // Forwarding action of the update leaving the last stage
  tsy_ptable_action_t update_action;
  logic               action_changed;
  logic               resend_matches;

  always_comb begin
    update_action        = '0;
    update_action.addr   = update_line_q[1];
    update_action.active = update_new_q[1].found;
    update_action.socket = update_new_q[1].socket;
    update_action.slot   = update_new_q[1].slot;
    update_action.write  = update_new_q[1].write;
  end

  assign action_changed = (update_old_q[1].found != update_new_q[1].found)
                          || (update_old_q[1].socket != update_new_q[1].socket)
                          || (update_old_q[1].slot != update_new_q[1].slot);
  assign resend_matches = action_new.active && (action_new.socket != socket_id_i)
                          && resend_expected.found
                          && (resend_expected.socket == action_new.socket)
                          && (resend_expected.slot == action_new.slot)
                          && (resend_expected.write == action_new.write);

  // Lookups and queries see every update accepted in an earlier cycle
  logic  [LATENCY-1:0][PT_LOOKUPS-1:0] lookup_late_q;
  pick_t [LATENCY-1:0][PT_LOOKUPS-1:0] lookup_expect_q;
  logic  [LATENCY-1:0]                 query_late_q;
  logic  [LATENCY-1:0]                 query_expect_q;
  pick_t [PT_LOOKUPS-1:0]              lookup_expect;
  logic  [PT_LOOKUPS-1:0]              lookup_matches;

  always_comb begin
    for (int p = 0; p < PT_LOOKUPS; p++) begin
      lookup_expect[p] = pick_line(shadow_valid_q, shadow_write_q, shadow_addr_q,
                                   lookup_addr_i[p]);
      lookup_matches[p] = {lookup_active_o[p], lookup_socket_o[p], lookup_slot_o[p],
                           lookup_write_o[p]} == lookup_expect_q[LATENCY-1][p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_late_q   <= '0;
      lookup_expect_q <= '0;
      query_late_q    <= '0;
      query_expect_q  <= '0;
    end else begin
      lookup_late_q   <= {lookup_late_q[LATENCY-2:0], lookup_valid_i};
      lookup_expect_q <= {lookup_expect_q[LATENCY-2:0], lookup_expect};
      query_late_q    <= {query_late_q[LATENCY-2:0], query_valid_i};
      query_expect_q  <= {query_expect_q[LATENCY-2:0],
                          line_marked(shadow_valid_q, shadow_marked_q, shadow_addr_q, query_addr_i)};
    end
  end

  // ===========================================================================
  // Own broadcasts in the order accepted
  // ===========================================================================

  own_msg_t                    own_queue_q[INJECT_SLOTS];
  logic     [INJECT_IDX_W-1:0] own_head_q;
  logic     [INJECT_IDX_W-1:0] own_tail_q;
  logic     [  INJECT_IDX_W:0] own_count_q;
  own_msg_t                    own_head;
  logic                        own_push;
  logic                        inject_take;
  logic                        inject_matches;

  assign own_push    = update_valid && update_own;
  assign inject_take = inject_valid_o && inject_ready_i;
  assign own_head    = own_queue_q[own_head_q];

  assign inject_matches = (own_count_q != '0)
                          && (inject_pkt_o.hdr.opcode == (own_head.deactivate ? OP_PDEACT : OP_PACT))
                          && (inject_pkt_o.hdr.pslot == own_head.slot)
                          && (inject_pkt_o.hdr.pwrite
                              == (own_head.write && !own_head.deactivate))
                          && (inject_pkt_o.hdr.addr == own_head.addr)
                          && (inject_pkt_o.hdr.src == socket_id_i) && inject_pkt_o.hdr.bcast
                          && (inject_pkt_o.hdr.cls == CLS_PER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_head_q  <= '0;
      own_tail_q  <= '0;
      own_count_q <= '0;
    end else begin
      if (own_push) begin
        own_tail_q <= own_tail_q + 1'b1;
      end
      if (inject_take) begin
        own_head_q <= own_head_q + 1'b1;
      end
      own_count_q <= own_count_q + (INJECT_IDX_W + 1)'(own_push)
                     - (INJECT_IDX_W + 1)'(inject_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_push) begin
      own_queue_q[own_tail_q] <= '{
          deactivate: update_deactivate,
          slot: update_slot,
          write: update_write,
          addr: update_line
      };
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  logic                           persist_wait_q;
  logic                           miss_wait_q;
  logic                           recall_wait_q;
  tsy_hdr_t                       persist_hdr_q;
  logic [PSLOT_W+LINE_ADDR_W+1:0] miss_q;
  logic [      LINE_ADDR_W:0]     recall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      persist_wait_q <= 1'b0;
      miss_wait_q    <= 1'b0;
      recall_wait_q  <= 1'b0;
    end else begin
      persist_wait_q <= persist_valid_i && !persist_ready_o;
      miss_wait_q    <= miss_valid_i && !miss_ready_o;
      recall_wait_q  <= recall_valid_i && !recall_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    persist_hdr_q <= persist_pkt_i.hdr;
    miss_q        <= {miss_deactivate_i, miss_slot_i, miss_write_i, miss_addr_i};
    recall_q      <= {recall_deactivate_i, recall_addr_i};
  end

  logic [SOCKET_W-1:0] persist_src;
  logic [ PSLOT_W-1:0] persist_slot;
  logic                persist_deactivate;
  tsy_ptable_vec_t     persist_select;
  tsy_ptable_vec_t     miss_select;
  tsy_ptable_vec_t     recall_select;
  logic                persist_held;
  logic                miss_held;
  logic                recall_held;
  logic                persist_legal;
  logic                miss_legal;
  logic                recall_legal;
  logic                env_hold;

  assign persist_src        = persist_pkt_i.hdr.src;
  assign persist_slot       = persist_pkt_i.hdr.pslot;
  assign persist_deactivate = persist_pkt_i.hdr.opcode == OP_PDEACT;
  assign persist_select     = entry_mask(persist_src, persist_slot);
  assign miss_select        = entry_mask(socket_id_i, miss_slot_i);
  assign recall_select      = entry_mask(socket_id_i, PSLOT_W'(PT_RECALL_SLOT));
  assign persist_held       = (persist_select & shadow_valid_q) != '0;
  assign miss_held          = (miss_select & shadow_valid_q) != '0;
  assign recall_held        = (recall_select & shadow_valid_q) != '0;

  // A socket activates a free slot, a miss slot only on a line that no other
  // miss slot of the socket holds, and a remote deactivate names the line of
  // its entry
  assign persist_legal = (persist_pkt_i.hdr.opcode == OP_PACT || persist_deactivate)
                         && (32'(persist_src) < SOCKETS_USED) && (persist_src != socket_id_i)
                         && (persist_slot <= PSLOT_W'(PT_RECALL_SLOT))
                         && (persist_deactivate
                             ? persist_held
                               && persist_pkt_i.hdr.addr == entry_line(persist_select, shadow_addr_q)
                             : !persist_held
                               && ((persist_slot == PSLOT_W'(PT_RECALL_SLOT))
                                   || !socket_holds(shadow_valid_q, shadow_addr_q, persist_src,
                                                    persist_pkt_i.hdr.addr)));

  assign miss_legal = (miss_slot_i < PSLOT_W'(PT_SLOTS))
                      && (miss_deactivate_i
                          ? miss_held
                          : !miss_held && !socket_holds(shadow_valid_q, shadow_addr_q, socket_id_i,
                                                        miss_addr_i));

  assign recall_legal = recall_deactivate_i ? recall_held : !recall_held;

  // Offers hold until taken
  assign env_hold = (!persist_wait_q || (persist_valid_i && persist_pkt_i.hdr == persist_hdr_q))
                    && (!miss_wait_q || (miss_valid_i
                        && {miss_deactivate_i, miss_slot_i, miss_write_i, miss_addr_i} == miss_q))
                    && (!recall_wait_q || (recall_valid_i
                        && {recall_deactivate_i, recall_addr_i} == recall_q))
                    && (32'(socket_id_i) < SOCKETS_USED);

`ifdef FORMAL

  // ===========================================================================
  // Proof forms, one expression each
  // ===========================================================================

  m_env_hold : assume property (@(posedge clk_i) !rst_ni || env_hold);
  m_env_persist : assume property (@(posedge clk_i) !rst_ni || !persist_valid_i || persist_legal);
  m_env_miss : assume property (@(posedge clk_i) !rst_ni || !miss_valid_i || miss_legal);
  m_env_recall : assume property (@(posedge clk_i) !rst_ni || !recall_valid_i || recall_legal);

  // One active entry per line, the lowest socket's
  f_one_active_per_line : assert property (@(posedge clk_i) !rst_ni || active_unique);
  f_active_lowest : assert property (@(posedge clk_i) !rst_ni || active_q == active_late_q);
  f_lookup_lowest :
  assert property (@(posedge clk_i) !rst_ni
                   || ((lookup_result_valid_o[LOOKUPS_CHECKED-1:0]
                        == lookup_late_q[LATENCY-1][LOOKUPS_CHECKED-1:0])
                       && ((lookup_matches[LOOKUPS_CHECKED-1:0]
                            | ~lookup_result_valid_o[LOOKUPS_CHECKED-1:0]) == '1)));
  f_action_lowest :
  assert property (@(posedge clk_i) !rst_ni || !update_late_q[1]
                   || (action_push == action_changed
                       && (!action_push || action_new == update_action)));
  f_resend_active :
  assert property (@(posedge clk_i) !rst_ni || update_late_q[1] || !action_push
                   || resend_matches);

  // Marking after a deactivate
  f_marked_after_deactivate :
  assert property (@(posedge clk_i) !rst_ni || marked_q == marked_late_q);
  f_query_marked :
  assert property (@(posedge clk_i) !rst_ni
                   || ((query_result_valid_o == query_late_q[LATENCY-1])
                       && (!query_result_valid_o || query_marked_o == query_expect_q[LATENCY-1])));

  // Updates take effect in the order accepted, so no deactivate overtakes its activate
  f_update_order : assert property (@(posedge clk_i) !rst_ni || table_matches);
  f_inject_order : assert property (@(posedge clk_i) !rst_ni || !inject_take || inject_matches);
  f_inject_bound : assert property (@(posedge clk_i) !rst_ni || own_count_q <= INJECT_SLOTS);

  // Reachability
  always_comb begin
    if (rst_ni) begin
      k_mark_set : cover ((marked_q & valid_q) != '0);
      k_active_moves : cover (update_late_q[1] && update_old_q[1].found && update_new_q[1].found
                              && update_old_q[1].socket != update_new_q[1].socket);
      k_back_to_back : cover (update_late_q == 2'b11 && update_line_q[0] == update_line_q[1]
                              && update_new_q[0].found != update_new_q[1].found);
      k_resend : cover (action_push && !update_late_q[1]);
      k_lookup_hit : cover (lookup_result_valid_o[0] && lookup_active_o[0]);
      k_query_hit : cover (query_result_valid_o && query_marked_o);
    end
  end

`else

  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  e_env_hold : assert property (@(posedge clk_i) disable iff (!rst_ni) env_hold)
  else $error("%m: an offer changed before it was taken");
  e_env_persist :
  assert property (@(posedge clk_i) disable iff (!rst_ni) persist_valid_i |-> persist_legal)
  else $error("%m: illegal remote persistent message");
  e_env_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_valid_i |-> miss_legal)
  else $error("%m: illegal miss-slot update");
  e_env_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recall_valid_i |-> recall_legal)
  else $error("%m: illegal recall update");

  // One active entry per line, the lowest socket's
  a_one_active_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_unique)
  else $error("%m: two active entries on one line");
  a_active_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q == active_late_q)
  else $error("%m: active set %h, expected %h", active_q, active_late_q);

  for (genvar p = 0; p < LOOKUPS_CHECKED; p++) begin : g_lookup
    a_lookup_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_valid_i[p] |-> ##LATENCY lookup_result_valid_o[p])
    else $error("%m: lookup result missing");
    a_lookup_lowest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_result_valid_o[p] |-> lookup_late_q[LATENCY-1][p] && lookup_matches[p])
    else $error("%m: lookup result is not the lowest valid entry of the line");
  end

  a_action_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_late_q[1] |-> action_push == action_changed)
  else $error("%m: action sent %b, active entry changed %b", action_push, action_changed);
  a_action_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_late_q[1] && action_push |-> action_new == update_action)
  else $error("%m: action %p, expected %p", action_new, update_action);
  a_resend_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !update_late_q[1] && action_push |-> resend_matches)
  else $error("%m: re-send %p is not another socket's active entry", action_new);

  // Marking after a deactivate
  a_marked_after_deactivate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marked_q == marked_late_q)
  else $error("%m: marked %h, expected %h", marked_q, marked_late_q);
  a_query_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   query_valid_i |-> ##LATENCY query_result_valid_o)
  else $error("%m: query result missing");
  a_query_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   query_result_valid_o |-> query_late_q[LATENCY-1]
                                            && query_marked_o == query_expect_q[LATENCY-1])
  else $error("%m: query gave marked %b, expected %b", query_marked_o,
              query_expect_q[LATENCY-1]);

  // Updates take effect in the order accepted, so no deactivate overtakes its activate
  a_update_order : assert property (@(posedge clk_i) disable iff (!rst_ni) table_matches)
  else $error("%m: table differs from the updates in acceptance order");
  a_inject_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_take |-> inject_matches)
  else $error("%m: broadcast %p out of order", inject_pkt_o.hdr);
  a_inject_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_count_q <= INJECT_SLOTS)
  else $error("%m: more own messages waiting than the checker holds");

  c_mark_set : cover property (@(posedge clk_i) disable iff (!rst_ni) (marked_q & valid_q) != '0);
  c_resend : cover property (@(posedge clk_i) disable iff (!rst_ni)
                             action_push && !update_late_q[1]);

`endif

endmodule
