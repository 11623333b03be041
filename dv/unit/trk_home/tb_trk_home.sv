// =============================================================================
// tb_trk_home.sv : home-snoop tracker with the home filter and socket models
// =============================================================================

module tb_trk_home;

  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned HF_LINES_TB = 1024;

  // Line stride that keeps one filter set: above the set and bank fields
  // and the tag bits folded into the bank
  localparam int unsigned HF_BANK_W = $clog2(HF_BANKS);
  localparam int unsigned ONE_SET_STRIDE = 1 << ($clog2(HF_LINES_TB) - $clog2(HF_WAYS) + HF_BANK_W);
  localparam int unsigned MAX_LINES = 40;
  localparam int unsigned ENGINE_SLOTS = 4;
  localparam int unsigned SNOOP_CREDITS = 15;
  localparam int unsigned DRAIN_LIMIT = 200000;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned YIELD_LIMIT = 250;
  localparam int unsigned MARK_SLACK = 10;
  localparam int unsigned KICK_SLACK = 200;
  localparam int unsigned FORWARD_PCT = 20;
  localparam int unsigned REFUSE_LIMIT = 100;
  localparam int unsigned SLOT_WAIT_LIMIT = 16;

  localparam int unsigned PORT_CHECK = 0;
  localparam int unsigned PORT_ENGINE = HF_PORT_ENGINE;
  localparam int unsigned PORT_SINK = HF_PORT_ARRIVAL;
  localparam tsy_agent_t SINK_AGENT = '{kind: AGK_PORT, index: AGENT_IDX_W'(HF_PORT_ARRIVAL)};
  localparam tsy_agent_t PARK_AGENT = '{kind: AGK_PORT, index: AGENT_IDX_W'(PORT_CHECK)};

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_ADDR_W-1:0] addr_t;

  // Home snoop of one line
  typedef enum int {
    SNP_IDLE,
    SNP_QUEUED,
    SNP_SENT,
    SNP_WAIT
  } snoop_state_e;

  // Request-engine slot driving the engine port of the filter
  typedef enum int {
    ENG_IDLE,
    ENG_ACQUIRE,
    ENG_TAKE,
    ENG_HOLD,
    ENG_RELEASE
  } engine_state_e;

  typedef struct {
    int         line;
    int         socket;
    bit         write;
    logic [7:0] tag;
    longint     due;
  } remote_req_t;

  typedef struct {
    tsy_trk_tokens_t tokens;
    int              line;
    longint          due;
    bit              direct;
  } flight_t;

  // Writeback sink on the arrival port of the filter
  typedef enum int {
    SINK_IDLE,
    SINK_ACQUIRE,
    SINK_RELEASE,
    SINK_WRITE,
    SINK_CLEAR,
    SINK_CLEAR_RELEASE
  } sink_state_e;

  typedef struct {
    int     entry;
    int     line;
    line_t  data;
    longint due;
  } write_t;

  typedef struct {
    engine_state_e  state;
    int             line;
    int             tokens;
    bit             owner;
    bit             shared;
    bit             cancelled;
    bit             sent;
    bit             forward;
    bit             pending;
    int             dest;
    tsy_hf_fields_t left;
    longint         due;
  } engine_t;

  // Lookup or marked check of the table model
  typedef struct {
    int     line;
    longint due;
  } ask_t;

  // ===========================================================================
  // Device under test and the home filter
  // ===========================================================================

  logic                                    clk;
  logic                                    rst_n;
  logic                                    hf_ready;
  logic               [      SOCKET_W-1:0] socket_id;
  logic               [     TIMEOUT_W-1:0] req_timeout;

  logic                                    home_snoop_valid;
  logic                                    home_snoop_ready;
  tsy_mesh_hsnp_t                          home_snoop;
  logic                                    home_rsp_valid;
  logic                                    home_rsp_ready;
  tsy_mesh_hrsp_t                          home_rsp;
  logic                                    home_data_valid;
  logic                                    home_data_ready;
  tsy_mesh_hdat_t                          home_data;
  logic                                    inject_req_valid;
  logic                                    inject_req_ready;
  tsy_pkt_t                                inject_req;
  logic                                    tokens_valid;
  logic                                    tokens_ready;
  tsy_trk_tokens_t                         tokens;
  logic                                    cancel_valid;
  logic                                    cancel_ready;
  tsy_rqe_cancel_t                         cancel;
  logic                                    done_valid;
  logic               [     TRK_IDX_W-1:0] done_entry;
  logic                                    home_write_valid;
  logic                                    home_write_ready;
  tsy_home_write_t                         home_write;
  logic                                    home_write_done_valid;
  logic               [     TRK_IDX_W-1:0] home_write_done_entry;
  logic                                    retry;
  logic                                    escalation;
  logic                                    idle;

  // Persistent table side
  logic                                    pact_valid;
  logic                                    pact_ready;
  logic                                    pact_write;
  addr_t                                   pact_addr;
  logic               [       PSLOT_W-1:0] pact_slot;
  logic                                    pdeact_valid;
  logic                                    pdeact_ready;
  logic               [       PSLOT_W-1:0] pdeact_slot;
  logic                                    query_valid;
  logic                                    query_ready;
  addr_t                                   query_addr;
  logic                                    query_result_valid;
  logic                                    query_marked;
  logic                                    lookup_valid;
  logic                                    lookup_ready;
  addr_t                                   lookup_addr;
  logic                                    lookup_result_valid;
  logic                                    lookup_active;
  logic               [      SOCKET_W-1:0] lookup_socket;
  logic               [       PSLOT_W-1:0] lookup_slot;
  logic                                    lookup_write;
  logic                                    yield_valid;
  logic                                    yield_ready;
  logic               [TRK_HOME_IDX_W-1:0] yield_entry;
  addr_t                                   yield_addr;
  logic                                    kick_valid;
  logic                                    kick_ready;
  tsy_ptable_action_t                      kick;

  // Recall entry and the victims that start it
  logic               [    HF_NUM_REQ-1:0] victim_valid;
  addr_t              [    HF_NUM_REQ-1:0] victim_addr;
  logic                                    recall_valid;
  logic                                    recall_ready;
  logic                                    recall_deactivate;
  addr_t                                   recall_addr;
  logic                                    recall;

  // Lowest free slot, offered while one is free
  logic               [      PT_SLOTS-1:0] slot_busy;
  logic                                    pact_open;

  always_comb begin
    pact_slot = '0;
    for (int i = PT_SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy[i]) begin
        pact_slot = PSLOT_W'(i);
      end
    end
  end

  assign pact_ready = pact_open && (slot_busy != '1);

  logic         [HF_NUM_REQ-1:0] hf_req_valid;
  logic         [HF_NUM_REQ-1:0] hf_req_ready;
  tsy_hf_req_t  [HF_NUM_REQ-1:0] hf_req;
  logic         [HF_NUM_REQ-1:0] hf_rsp_valid;
  logic         [HF_NUM_REQ-1:0] hf_rsp_ready;
  tsy_hf_rsp_t  [HF_NUM_REQ-1:0] hf_rsp;
  tsy_tag_err_t                  hf_err;

  // Testbench drives every filter port except the tracker's
  logic                          check_req_valid;
  tsy_hf_req_t                   check_req;
  logic                          engine_req_valid;
  tsy_hf_req_t                   engine_req;
  logic                          dut_hf_req_valid;
  tsy_hf_req_t                   dut_hf_req;
  logic                          dut_hf_rsp_ready;
  logic                          sink_req_valid;
  tsy_hf_req_t                   sink_req;

  always_comb begin
    hf_req_valid               = '0;
    hf_req                     = '0;
    hf_req_valid[PORT_CHECK]   = check_req_valid;
    hf_req[PORT_CHECK]         = check_req;
    hf_req_valid[PORT_ENGINE]  = engine_req_valid;
    hf_req[PORT_ENGINE]        = engine_req;
    hf_req_valid[PORT_SINK]    = sink_req_valid;
    hf_req[PORT_SINK]          = sink_req;
    hf_rsp_ready               = '1;
    hf_req_valid[HF_PORT_HOME] = dut_hf_req_valid;
    hf_req[HF_PORT_HOME]       = dut_hf_req;
    hf_rsp_ready[HF_PORT_HOME] = dut_hf_rsp_ready;
  end

  // Banked intake ports, unused here
  logic        [HF_BANKS-1:0] unused_hf_ik_req_ready;
  logic        [HF_BANKS-1:0] unused_hf_ik_rsp_valid;
  tsy_hf_rsp_t [HF_BANKS-1:0] unused_hf_ik_rsp;

  tsy_hfilter #(
      .LINES(HF_LINES_TB)
  ) u_hfilter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (hf_ready),
      .req_valid_i(hf_req_valid),
      .req_ready_o(hf_req_ready),
      .req_i      (hf_req),
      .rsp_valid_o(hf_rsp_valid),
      .rsp_ready_i(hf_rsp_ready),
      .rsp_o      (hf_rsp),
      .hf_ik_req_valid_i('0),
      .hf_ik_req_ready_o(unused_hf_ik_req_ready),
      .hf_ik_req_i('0),
      .hf_ik_rsp_valid_o(unused_hf_ik_rsp_valid),
      .hf_ik_rsp_ready_i('1),
      .hf_ik_rsp_o(unused_hf_ik_rsp),
      .err_o      (hf_err)
  );

  tsy_trk_home u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .socket_id_i            (socket_id),
      .req_timeout_i          (req_timeout),
      .home_snoop_valid_i     (home_snoop_valid),
      .home_snoop_ready_o     (home_snoop_ready),
      .home_snoop_i           (home_snoop),
      .home_rsp_valid_o       (home_rsp_valid),
      .home_rsp_ready_i       (home_rsp_ready),
      .home_rsp_o             (home_rsp),
      .home_data_valid_o      (home_data_valid),
      .home_data_ready_i      (home_data_ready),
      .home_data_o            (home_data),
      .hf_req_valid_o         (dut_hf_req_valid),
      .hf_req_ready_i         (hf_req_ready[HF_PORT_HOME]),
      .hf_req_o               (dut_hf_req),
      .hf_rsp_valid_i         (hf_rsp_valid[HF_PORT_HOME]),
      .hf_rsp_ready_o         (dut_hf_rsp_ready),
      .hf_rsp_i               (hf_rsp[HF_PORT_HOME]),
      .inject_req_valid_o     (inject_req_valid),
      .inject_req_ready_i     (inject_req_ready),
      .inject_req_o           (inject_req),
      .tokens_valid_i         (tokens_valid),
      .tokens_ready_o         (tokens_ready),
      .tokens_i               (tokens),
      .cancel_valid_o         (cancel_valid),
      .cancel_ready_i         (cancel_ready),
      .cancel_o               (cancel),
      .done_valid_o           (done_valid),
      .done_entry_o           (done_entry),
      .home_write_valid_o     (home_write_valid),
      .home_write_ready_i     (home_write_ready),
      .home_write_o           (home_write),
      .home_write_done_valid_i(home_write_done_valid),
      .home_write_done_entry_i(home_write_done_entry),
      .pact_valid_o           (pact_valid),
      .pact_ready_i           (pact_ready),
      .pact_write_o           (pact_write),
      .pact_addr_o            (pact_addr),
      .pact_slot_i            (pact_slot),
      .pdeact_valid_o         (pdeact_valid),
      .pdeact_ready_i         (pdeact_ready),
      .pdeact_slot_o          (pdeact_slot),
      .query_valid_o          (query_valid),
      .query_ready_i          (query_ready),
      .query_addr_o           (query_addr),
      .query_result_valid_i   (query_result_valid),
      .query_marked_i         (query_marked),
      .lookup_valid_o         (lookup_valid),
      .lookup_ready_i         (lookup_ready),
      .lookup_addr_o          (lookup_addr),
      .lookup_result_valid_i  (lookup_result_valid),
      .lookup_active_i        (lookup_active),
      .lookup_socket_i        (lookup_socket),
      .lookup_slot_i          (lookup_slot),
      .lookup_write_i         (lookup_write),
      .yield_valid_i          (yield_valid),
      .yield_ready_o          (yield_ready),
      .yield_entry_i          (yield_entry),
      .yield_addr_i           (yield_addr),
      .kick_valid_o           (kick_valid),
      .kick_ready_i           (kick_ready),
      .kick_o                 (kick),
      .victim_valid_i         (victim_valid),
      .victim_addr_i          (victim_addr),
      .recall_valid_o         (recall_valid),
      .recall_ready_i         (recall_ready),
      .recall_deactivate_o    (recall_deactivate),
      .recall_addr_o          (recall_addr),
      .recall_o               (recall),
      .retry_o                (retry),
      .escalation_o           (escalation),
      .idle_o                 (idle)
  );

  // Every full set names its victim. The testbench can name the line of a
  // writeback in the sink on the sink's port, as its set full would.
  logic  victim_poke;
  addr_t victim_poke_addr;

  for (genvar p = 0; p < HF_NUM_REQ; p++) begin : g_victim
    if (p == PORT_SINK) begin : g_poke
      assign victim_valid[p] = victim_poke;
      assign victim_addr[p]  = victim_poke_addr;
    end else begin : g_full
      assign victim_valid[p] = hf_rsp_valid[p] && hf_rsp_ready[p]
                               && (hf_rsp[p].status == TRS_SET_FULL);
      assign victim_addr[p] = hf_rsp[p].addr;
    end
  end

  // Entries that still collect take a yield
  logic [TRK_SNOOP_RSV-1:0] entry_collecting;

  // Entries whose recall waits for its acquire answer, and recalls that
  // have given their line up to another socket
  logic [TRK_SNOOP_RSV-1:0] entry_recall_acquire;
  logic [TRK_SNOOP_RSV-1:0] entry_recall_yielded;
  logic [TRK_SNOOP_RSV-1:0] entry_recall_yielded_q;

  // Entry and persistent phases, shown when the drain fails
  tsy_trk_home_pkg::tsy_trk_home_state_e [TRK_SNOOP_RSV-1:0] entry_state;
  tsy_trk_home_pkg::tsy_trk_home_phase_e [TRK_SNOOP_RSV-1:0] entry_phase;

  for (genvar i = 0; i < TRK_SNOOP_RSV; i++) begin : g_collecting
    assign entry_state[i] = u_dut.g_entry[i].u_entry.state_q;
    assign entry_phase[i] = u_dut.g_entry[i].u_entry.u_persist.phase_q;
    assign entry_collecting[i] = u_dut.g_entry[i].u_entry.collecting;
    assign entry_recall_yielded[i] = u_dut.g_entry[i].u_entry.recall_q
                                     && u_dut.g_entry[i].u_entry.yield_q;
    assign entry_recall_acquire[i] = u_dut.g_entry[i].u_entry.recall_open_q
                                     && (u_dut.g_entry[i].u_entry.state_q
                                         == tsy_trk_home_pkg::HS_ACQ_WAIT);
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string          test_name;
  int             seed;
  int             num_lines;
  int             traffic_cycles;
  int             traffic_limit;
  int             ready_pct;
  int             snoop_pct;
  int             engine_pct;
  int             evict_pct;
  int             remote_delay_max;
  int             flight_delay_max;
  int             write_delay_min;
  int             write_delay_max;
  bit             traffic_on;
  bit             evict_in_drain;
  bit             checking;
  int             line_stride;
  int             table_ready_pct;
  int             other_pct;
  int             deaf_pct;
  int             warmup_cycles;
  bit             deaf_all;
  int             sink_pct;
  int             sink_delay_min;
  int             sink_delay_max;
  bit             recall_all;
  bit             sink_poke;
  bit             resend_hold;

  // ===========================================================================
  // Model state
  // ===========================================================================

  addr_t          line_addr            [    MAX_LINES];
  line_t          latest               [    MAX_LINES];
  line_t          memory               [    MAX_LINES];
  int             remote_tokens        [    MAX_LINES] [NUM_SOCKETS];
  bit             remote_owner         [    MAX_LINES] [NUM_SOCKETS];
  bit             remote_dirty         [    MAX_LINES];
  int             flight_tokens        [    MAX_LINES];
  bit             flight_owner         [    MAX_LINES];
  snoop_state_e   snoop_state          [    MAX_LINES];
  bit             snoop_unique         [    MAX_LINES];
  longint         snoop_due            [    MAX_LINES];
  int             snoop_queue          [            $];
  int             snoops_out;
  remote_req_t    remote_reqs          [            $];
  flight_t        flights              [            $];
  write_t         writes               [            $];
  engine_t        engines              [ ENGINE_SLOTS];
  bit             engine_req_busy;
  sink_state_e    sink_state;
  flight_t        sink_flight;
  tsy_hf_fields_t sink_fields;
  bit             sink_sent;
  bit             sink_req_busy;
  longint         sink_due;
  bit             recalled             [    MAX_LINES];
  bit             forward_hold         [    MAX_LINES];
  int             poke_line;
  tsy_hf_fields_t home_left;

  // Persistent table of this socket, own socket zero
  bit             pt_valid             [    MAX_LINES] [NUM_SOCKETS];
  bit             pt_write             [    MAX_LINES] [NUM_SOCKETS];
  bit             pt_marked            [    MAX_LINES] [NUM_SOCKETS];
  longint         pt_mark_time         [    MAX_LINES] [NUM_SOCKETS];
  longint         pt_until             [    MAX_LINES] [NUM_SOCKETS];
  int             slot_line            [     PT_SLOTS];
  bit             slot_recall          [     PT_SLOTS];
  bit             deaf                 [    MAX_LINES];
  longint         other_seen           [    MAX_LINES];
  ask_t           lookups              [            $];
  ask_t           queries              [            $];
  bit             yield_hold;
  longint         yield_due            [TRK_SNOOP_RSV];

  // Per request of the local home
  int             request_pacts        [    MAX_LINES];
  int             request_bcasts       [    MAX_LINES];
  longint         request_start        [    MAX_LINES];
  // The snoop outstanding at the activation is still unanswered
  bit             waiting_grant        [    MAX_LINES];

  longint         cycle;
  longint         traffic_start;
  longint         drain_start;
  longint         drain_end;
  int             errors;
  int             checks;

  // Counts
  int             count_snoops;
  int             count_retry;
  int             count_shared;
  int             count_unique;
  int             count_data;
  int             count_bcast;
  int             count_resend;
  int             count_cancel;
  int             count_write;
  int             count_done;
  int             count_evict;
  int             count_engine_take;
  int             count_stray;
  int             count_set_full;
  int             count_pact;
  int             count_pdeact;
  int             count_escalation;
  int             count_lookup;
  int             count_marked;
  int             count_kick;
  int             count_yield;
  int             count_yield_taken;
  int             count_forward;
  int             count_other;
  int             count_recall_act;
  int             count_recall_deact;
  int             count_recall_pslot;
  int             count_recall_pslot_deact;
  int             most_recalls;
  int             count_recall_event;
  int             count_recall_one;
  int             count_recall_several;
  int             count_recall_dirty;
  int             count_recall_bound;
  int             count_recall_pending;
  int             count_recall_yield;
  int             count_recall_overlap;
  int             count_freed;
  int             count_sink;
  int             count_victim;
  int             count_recall_start;
  int             count_sink_handed;
  int             count_refused;

  // Line of the active recall, and of the last one ended, or -1
  int             recall_line;
  int             recall_last;

  // Victim line an engine entry is sent after, or -1
  int             race_line;
  bit             recall_races;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  function automatic int line_of(addr_t addr);
    for (int l = 0; l < num_lines; l++) begin
      if (line_addr[l] == addr) begin
        return l;
      end
    end
    fail($sformatf("unknown line %h", addr));
    return 0;
  endfunction

  function automatic line_t new_value();
    line_t value;
    for (int w = 0; w < LINE_W / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Local home snoop of a line, queued for sending
  function automatic void queue_snoop(int l, bit want_unique);
    snoop_state[l]    = SNP_QUEUED;
    snoop_unique[l]   = want_unique;
    request_pacts[l]  = 0;
    request_bcasts[l] = 0;
    request_start[l]  = cycle;
    snoop_queue.push_back(l);
    count_snoops++;
  endfunction

  function automatic int remote_total(int l);
    int total;
    total = 0;
    for (int s = 1; s < NUM_SOCKETS; s++) begin
      total += remote_tokens[l][s];
    end
    return total;
  endfunction

  function automatic bit remote_has_owner(int l);
    for (int s = 1; s < NUM_SOCKETS; s++) begin
      if (remote_owner[l][s]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Active entry of a line: the valid entry of the lowest socket
  function automatic int active_socket(int l);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (pt_valid[l][s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic bit marked_since(int l, longint limit);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (pt_valid[l][s] && pt_marked[l][s] && pt_mark_time[l][s] < limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A deactivate marks every other valid entry of the line
  function automatic void pt_deactivate(int l, int s);
    pt_valid[l][s]  = 1'b0;
    pt_marked[l][s] = 1'b0;
    for (int o = 0; o < NUM_SOCKETS; o++) begin
      if (o != s && pt_valid[l][o] && !pt_marked[l][o]) begin
        pt_marked[l][o]    = 1'b1;
        pt_mark_time[l][o] = cycle;
      end
    end
  endfunction

  function automatic int other_line();
    int first;
    first = $urandom_range(0, num_lines - 1);
    for (int k = 0; k < num_lines; k++) begin
      int l;
      l = (first + k) % num_lines;
      if (active_socket(l) > 0) begin
        return l;
      end
    end
    return -1;
  endfunction

  function automatic int engine_of(int l);
    for (int e = 0; e < ENGINE_SLOTS; e++) begin
      if (engines[e].state != ENG_IDLE && engines[e].line == l) begin
        return e;
      end
    end
    return -1;
  endfunction

  // Tokens leave a remote socket for the home
  function automatic void send_home(int l, int s, int count, bit owner, bit with_data,
                                    logic [7:0] tag, tsy_cls_e cls);
    flight_t flight;
    bit      dirty;
    dirty = owner && remote_dirty[l];
    flight.tokens.entry = TRK_IDX_W'(tag);
    flight.tokens.pkt = tokens_pkt(
        cls,
        SOCKET_W'(s),
        '0,
        tag,
        line_addr[l],
        TOKEN_W'(count),
        owner,
        dirty,
        1'b0,
        with_data,
        latest[l]
    );
    flight.line = l;
    flight.due = cycle + $urandom_range(1, flight_delay_max);
    flight.direct = 1'b0;
    remote_tokens[l][s] -= count;
    if (owner) begin
      remote_owner[l][s] = 1'b0;
      remote_dirty[l]    = 1'b0;
    end
    flight_tokens[l] += count;
    flight_owner[l] |= owner;
    flights.push_back(flight);
  endfunction

  // ===========================================================================
  // Answers to the local home
  // ===========================================================================

  function automatic void home_answer(int txn, bit with_data, tsy_mrsp_op_e opcode,
                                      tsy_mstate_e state, line_t data, bit poison);
    int l;
    l = txn;
    if (l >= num_lines || snoop_state[l] != SNP_SENT) begin
      fail($sformatf("answer for txn %0d with no snoop outstanding", txn));
      return;
    end
    snoops_out--;
    if (!with_data && opcode == MRSP_RETRY) begin
      count_retry++;
      check(state == MST_I, $sformatf("line %0d: retry with state %0d", l, state));
      snoop_state[l] = SNP_WAIT;
      snoop_due[l]   = cycle + $urandom_range(4, 60);
      return;
    end
    snoop_state[l]   = SNP_IDLE;
    waiting_grant[l] = 1'b0;
    if (with_data) begin
      count_data++;
      check(!snoop_unique[l], $sformatf("line %0d: unique snoop answered with data", l));
      check(state == MST_SC && !poison, $sformatf("line %0d: data answer state %0d", l, state));
      check(data == latest[l], $sformatf("line %0d: data answer holds a stale line", l));
      check(!remote_dirty[l] || remote_has_owner(l), $sformatf(
            "line %0d: data answer while dirty data is unowned", l));
      return;
    end
    check(opcode == MRSP_SNP_RESP, $sformatf("line %0d: answer opcode %0d", l, opcode));
    check(memory[l] == latest[l], $sformatf("line %0d: granted while memory is stale", l));
    check(!remote_has_owner(l) && !flight_owner[l], $sformatf(
          "line %0d: granted while the owner token is away", l));
    if (state == MST_UC) begin
      count_unique++;
      check(remote_total(l) == 0 && flight_tokens[l] == 0, $sformatf(
            "line %0d: unique grant with %0d tokens away", l, remote_total(l) + flight_tokens[l]));
      // The home stores and writes the line back at once
      if ($urandom_range(0, 1) == 0) begin
        latest[l] = new_value();
        memory[l] = latest[l];
      end
    end else begin
      count_shared++;
      check(state == MST_SC && !snoop_unique[l], $sformatf(
            "line %0d: answer state %0d to a %s snoop",
            l,
            state,
            snoop_unique[l] ? "unique" : "shared"
            ));
    end
  endfunction

  // ===========================================================================
  // Remote sockets answer a broadcast
  // ===========================================================================

  function automatic void remote_serve(remote_req_t req);
    int l;
    int s;
    l = req.line;
    s = req.socket;
    // Transient requests are ignored while the table holds the line
    if (deaf[l] || active_socket(l) >= 0) begin
      return;
    end
    if (req.write) begin
      if (remote_tokens[l][s] > 0) begin
        send_home(l, s, remote_tokens[l][s], remote_owner[l][s], remote_owner[l][s], req.tag,
                  CLS_RSP);
      end
    end else if (remote_owner[l][s]) begin
      if (remote_tokens[l][s] >= 2) begin
        send_home(l, s, 1, 1'b0, 1'b1, req.tag, CLS_RSP);
      end else begin
        send_home(l, s, 1, 1'b1, 1'b1, req.tag, CLS_RSP);
      end
    end
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  logic check_pending;
  int   check_line;
  bit   check_done;

  // Directed operations on the check port
  bit          directed_on;
  bit          directed_seen;
  tsy_hf_rsp_t directed_rsp;
  logic tokens_hold;
  logic snoop_hold;

  task automatic drive_cycle();
    // Transfers of the last edge
    if (home_rsp_valid && home_rsp_ready) begin
      home_answer(home_rsp.txn, 1'b0, home_rsp.opcode, home_rsp.state, '0, 1'b0);
    end
    if (home_data_valid && home_data_ready) begin
      home_answer(home_data.txn, 1'b1, MRSP_SNP_RESP, home_data.state, home_data.data,
                  home_data.poison);
    end
    if (inject_req_valid && inject_req_ready) begin
      int l;
      count_bcast++;
      l = line_of(inject_req.hdr.addr);
      check(
          inject_req.hdr.cls == CLS_REQ && inject_req.hdr.bcast && inject_req.hdr.src == socket_id,
          "broadcast header");
      check(inject_req.hdr.tag >= TRK_HOME_BASE && inject_req.hdr.tag < TRK_ENTRIES, $sformatf(
            "broadcast tag %0d", inject_req.hdr.tag));
      if (snoop_state[l] != SNP_IDLE) begin
        request_bcasts[l]++;
      end
      for (int s = 1; s < NUM_SOCKETS; s++) begin
        remote_req_t req;
        req.line   = l;
        req.socket = s;
        req.write  = (inject_req.hdr.opcode == OP_GETM);
        req.tag    = inject_req.hdr.tag;
        req.due    = cycle + $urandom_range(2, remote_delay_max);
        remote_reqs.push_back(req);
      end
    end
    if (retry) begin
      count_resend++;
    end
    if (u_dut.tokens_alloc) begin
      count_stray++;
    end
    if (hf_rsp_valid[HF_PORT_HOME] && hf_rsp[HF_PORT_HOME].status == TRS_SET_FULL) begin
      count_set_full++;
    end
    if (done_valid) begin
      count_done++;
      check(done_entry >= TRK_HOME_BASE && done_entry < TRK_ENTRIES, "done entry");
      yield_due[int'(done_entry)-TRK_HOME_BASE] = 0;
    end
    if (cancel_valid && cancel_ready) begin
      int l;
      int e;
      count_cancel++;
      l = line_of(cancel.addr);
      e = int'(cancel.entry);
      // A forwarding entry serves another socket and ignores cancels
      if (e < ENGINE_SLOTS && engines[e].line == l && engines[e].state == ENG_HOLD
          && !engines[e].forward) begin
        engines[e].cancelled = 1'b1;
      end
    end
    if (home_write_valid && home_write_ready) begin
      write_t write;
      count_write++;
      write.entry = int'(home_write.entry);
      write.line  = line_of(home_write.addr);
      write.data  = home_write.data;
      write.due   = cycle + $urandom_range(write_delay_min, write_delay_max);
      check(!home_write.poison, "home write poisoned");
      check(home_write.data == latest[write.line], $sformatf(
            "line %0d: home write of a stale line", write.line));
      writes.push_back(write);
    end
    if (home_snoop_valid && home_snoop_ready) begin
      snoop_hold = 1'b0;
    end
    if (tokens_valid && tokens_ready) begin
      tokens_hold = 1'b0;
    end
    if (engine_req_valid && hf_req_ready[PORT_ENGINE]) begin
      engine_req_busy = 1'b0;
    end
    if (sink_req_valid && hf_req_ready[PORT_SINK]) begin
      sink_req_busy = 1'b0;
    end
    victim_poke <= 1'b0;
    if (poke_line >= 0) begin
      victim_poke      <= 1'b1;
      victim_poke_addr <= line_addr[poke_line];
      poke_line = -1;
    end
    if (check_req_valid && hf_req_ready[PORT_CHECK]) begin
      check_pending = 1'b0;
    end
    if (yield_valid && yield_ready) begin
      yield_hold = 1'b0;
    end

    // Persistent table
    if (pact_valid && pact_ready) begin
      int l;
      int slot;
      bit for_recall;
      l          = line_of(pact_addr);
      slot       = int'(pact_slot);
      for_recall = u_dut.u_table.recall_pslot_q[u_dut.u_table.pact_head.entry];
      count_pact++;
      check(!pt_valid[l][0], $sformatf("line %0d: second own entry", l));
      check(slot_line[slot] < 0, $sformatf("slot %0d granted twice", slot));
      check(!marked_since(l, cycle - MARK_SLACK), $sformatf(
            "line %0d: activated while a marked entry waits", l));
      if (for_recall) begin
        int held;
        held = 0;
        for (int i = 0; i < PT_SLOTS; i++) begin
          held += (slot_line[i] >= 0 && slot_recall[i]);
        end
        count_recall_pslot++;
        recalled[l] = 1'b1;
        check(pact_write, $sformatf("line %0d: recall activated as a read", l));
        check(held < tsy_trk_home_pkg::HOME_RECALL_PSLOTS, $sformatf(
              "line %0d: recall takes a persistent slot while recalls hold %0d", l, held));
        check(recall_line != l, $sformatf("line %0d: recalled in two slots", l));
      end else begin
        request_pacts[l]++;
        check(request_pacts[l] <= 1, $sformatf("line %0d: one request made persistent twice", l));
      end
      // A write queued for an earlier unique snoop can still be taken once
      // a shared one waits, and serves it as well
      if (snoop_state[l] != SNP_IDLE && !for_recall) begin
        check(pact_write == snoop_unique[l] || pact_write, $sformatf(
              "line %0d: persistent %s for a %s snoop",
              l,
              pact_write ? "write" : "read",
              snoop_unique[l] ? "unique" : "shared"
              ));
      end
      if (deaf_all && !for_recall) begin
        // Every broadcast goes unanswered, so each request takes exactly
        // the transient attempts and then the timeouts of both
        check(request_bcasts[l] == ATTEMPTS_PERSIST, $sformatf(
              "line %0d: %0d broadcasts before the escalation", l, request_bcasts[l]));
        check(cycle - request_start[l] >= ATTEMPTS_PERSIST * longint'(req_timeout), $sformatf(
              "line %0d: escalated %0d cycles after the snoop", l, cycle - request_start[l]));
      end
      pt_valid[l][0]    = 1'b1;
      pt_write[l][0]    = pact_write;
      pt_marked[l][0]   = 1'b0;
      slot_line[slot]   = l;
      slot_recall[slot] = for_recall;
      waiting_grant[l]  = (snoop_state[l] != SNP_IDLE) && !for_recall;
      slot_busy[slot] <= 1'b1;
    end
    if (pdeact_valid && pdeact_ready) begin
      int l;
      int slot;
      slot = int'(pdeact_slot);
      count_pdeact++;
      if (slot >= PT_SLOTS || slot_line[slot] < 0) begin
        fail($sformatf("deactivate of free slot %0d", slot));
      end else begin
        l = slot_line[slot];
        check(pt_valid[l][0], $sformatf("line %0d: deactivate without an entry", l));
        check(!waiting_grant[l], $sformatf("line %0d: deactivated before a grant", l));
        pt_deactivate(l, 0);
        if (slot_recall[slot]) begin
          count_recall_pslot_deact++;
        end
        slot_line[slot]   = -1;
        slot_recall[slot] = 1'b0;
        slot_busy[slot] <= 1'b0;
      end
    end
    if (escalation) begin
      count_escalation++;
    end
    if (recall_valid && recall_ready) begin
      int l;
      l = line_of(recall_addr);
      if (!recall_deactivate) begin
        int holders;
        count_recall_act++;
        check(recall_line < 0, $sformatf(
              "line %0d: second recall while line %0d recalls", l, recall_line));
        check(!pt_valid[l][0], $sformatf("line %0d: recall over an own entry", l));
        check(!marked_since(l, cycle - MARK_SLACK), $sformatf(
              "line %0d: recall activated while a marked entry waits", l));
        holders = 0;
        for (int s = 1; s < NUM_SOCKETS; s++) begin
          holders += (remote_tokens[l][s] > 0);
        end
        if (holders == 1) count_recall_one++;
        if (holders > 1) count_recall_several++;
        if (remote_dirty[l] && remote_has_owner(l)) count_recall_dirty++;
        foreach (writes[i]) begin
          if (writes[i].line == recall_last) begin
            count_recall_overlap++;
            break;
          end
        end
        recall_line    = l;
        recalled[l]    = 1'b1;
        pt_valid[l][0] = 1'b1;
        pt_write[l][0] = 1'b1;
        pt_marked[l][0] = 1'b0;
      end else begin
        count_recall_deact++;
        check(recall_line == l, $sformatf("line %0d: recall deactivate for line %0d", l, recall_line
              ));
        check(pt_valid[l][0], $sformatf("line %0d: recall deactivate without an entry", l));
        pt_deactivate(l, 0);
        recall_line = -1;
        recall_last = l;
      end
    end
    if (recall) begin
      count_recall_event++;
    end
    most_recalls = ($countones(u_dut.entry_recall) > most_recalls) ? $countones(u_dut.entry_recall)
                   : most_recalls;

    count_victim += $countones(victim_valid);
    if (u_dut.recall_alloc) begin
      count_recall_start++;
      // Half the recalls race an engine entry for the victim
      if (recall_races && $urandom_range(0, 1) == 0) begin
        race_line = line_of(u_dut.victim_addr);
      end
    end

    // A freed way has every token home and memory current
    foreach (hf_rsp_valid[p]) begin
      if (hf_rsp_valid[p] && hf_rsp[p].status == TRS_FREED && (p == HF_PORT_HOME || p == PORT_SINK))
          begin
        int l;
        l = line_of(hf_rsp[p].addr);
        count_freed++;
        check(remote_total(l) == 0 && flight_tokens[l] == 0, $sformatf(
              "line %0d: way freed with %0d tokens away", l, remote_total(l) + flight_tokens[l]));
        check(memory[l] == latest[l], $sformatf("line %0d: way freed with memory stale", l));
      end
    end
    if (hf_rsp_valid[HF_PORT_HOME]) begin
      int row;
      row = int'(hf_rsp[HF_PORT_HOME].id) - TRK_HOME_BASE;
      if (row >= 0 && row < TRK_SNOOP_RSV && entry_recall_acquire[row]) begin
        if (hf_rsp[HF_PORT_HOME].status == TRS_BUSY) begin
          count_recall_bound++;
        end
        if (hf_rsp[HF_PORT_HOME].status inside {TRS_ACQUIRED, TRS_ALLOCATED}
            && hf_rsp[HF_PORT_HOME].fields.write_pending) begin
          count_recall_pending++;
        end
        // Another socket's persistent request can meet the recall before
        // the recall entry is active
        if (recall_races && hf_rsp[HF_PORT_HOME].status == TRS_ACQUIRED && $urandom_range(
                0, 2
            ) == 0) begin
          int l;
          int o;
          l = line_of(hf_rsp[HF_PORT_HOME].addr);
          o = $urandom_range(1, NUM_SOCKETS - 1);
          if (!pt_valid[l][o]) begin
            count_other++;
            pt_valid[l][o]  = 1'b1;
            pt_write[l][o]  = $urandom_range(0, 1);
            pt_marked[l][o] = 1'b0;
            pt_until[l][o]  = cycle + $urandom_range(200, 1500);
          end
        end
      end
    end
    if (lookup_valid && lookup_ready) begin
      count_lookup++;
      lookups.push_back('{line: line_of(lookup_addr), due: cycle + 2});
    end
    if (query_valid && query_ready) begin
      queries.push_back('{line: line_of(query_addr), due: cycle + 2});
    end
    if (kick_valid && kick_ready) begin
      int l;
      count_kick++;
      l = line_of(kick.addr);
      check(kick.active && kick.socket != socket_id, $sformatf(
            "line %0d: kick without another socket's request", l));
      check(other_seen[l] + KICK_SLACK >= cycle, $sformatf(
            "line %0d: kick long after another socket's request", l));
    end
    if (u_dut.u_out.bcast_push) begin
      int l;
      l = line_of(u_dut.u_out.bcast_push_data.addr);
      check(!pt_valid[l][0], $sformatf("line %0d: broadcast while persistent", l));
    end
    for (int e = 0; e < TRK_SNOOP_RSV; e++) begin
      if (entry_recall_yielded[e] && !entry_recall_yielded_q[e]) begin
        count_recall_yield++;
      end
      entry_recall_yielded_q[e] = entry_recall_yielded[e];
      if (u_dut.entry_yield[e] && entry_collecting[e]) begin
        count_yield_taken++;
        if (yield_due[e] == 0) begin
          yield_due[e] = cycle + YIELD_LIMIT;
        end
      end
      if (yield_due[e] != 0 && yield_due[e] < cycle) begin
        fail($sformatf("entry %0d: no done pulse after a yield", e));
        yield_due[e] = 0;
      end
    end

    // Table results three cycles after acceptance, in order
    lookup_result_valid <= 1'b0;
    if (lookups.size() > 0 && lookups[0].due <= cycle) begin
      ask_t ask;
      int   s;
      ask = lookups.pop_front();
      s   = active_socket(ask.line);
      lookup_result_valid <= 1'b1;
      lookup_active       <= (s >= 0);
      lookup_socket       <= SOCKET_W'((s >= 0) ? s : 0);
      lookup_write        <= (s >= 0) && pt_write[ask.line][s];
      lookup_slot         <= '0;
      if (s == 0) begin
        for (int i = 0; i < PT_SLOTS; i++) begin
          if (slot_line[i] == ask.line) begin
            lookup_slot <= PSLOT_W'(i);
          end
        end
      end
    end
    query_result_valid <= 1'b0;
    if (queries.size() > 0 && queries[0].due <= cycle) begin
      ask_t ask;
      bit   marked;
      ask    = queries.pop_front();
      marked = marked_since(ask.line, cycle + 1);
      if (marked) begin
        count_marked++;
      end
      query_result_valid <= 1'b1;
      query_marked       <= marked;
    end

    // Other sockets' persistent requests come and go
    for (int l = 0; l < num_lines; l++) begin
      for (int s = 1; s < NUM_SOCKETS; s++) begin
        if (pt_valid[l][s] && pt_until[l][s] <= cycle) begin
          pt_deactivate(l, s);
        end
      end
      if (active_socket(l) > 0) begin
        other_seen[l] = cycle;
      end
    end
    if (traffic_on && $urandom_range(0, 9999) < other_pct) begin
      int l;
      int s;
      l = $urandom_range(0, num_lines - 1);
      s = $urandom_range(1, NUM_SOCKETS - 1);
      if (!pt_valid[l][s]) begin
        count_other++;
        pt_valid[l][s]  = 1'b1;
        pt_write[l][s]  = $urandom_range(0, 1);
        pt_marked[l][s] = 1'b0;
        pt_until[l][s]  = cycle + $urandom_range(200, 1500);
      end
    end

    // Remote holders forward to this socket's active request
    for (int l = 0; l < num_lines; l++) begin
      if (active_socket(l) == 0 && !forward_hold[l] && $urandom_range(0, 7) == 0) begin
        int s;
        s = $urandom_range(1, NUM_SOCKETS - 1);
        if (pt_write[l][0] && remote_tokens[l][s] > 0) begin
          count_forward++;
          send_home(l, s, remote_tokens[l][s], remote_owner[l][s], remote_owner[l][s],
                    8'(TRK_HOME_BASE), CLS_RSP);
        end else if (!pt_write[l][0] && remote_owner[l][s]) begin
          count_forward++;
          send_home(l, s, 1, 1'b1, 1'b1, 8'(TRK_HOME_BASE), CLS_RSP);
        end
      end
    end

    // Engine responses
    if (hf_rsp_valid[PORT_ENGINE]) begin
      int e;
      e = int'(hf_rsp[PORT_ENGINE].id);
      unique case (engines[e].state)
        ENG_ACQUIRE: begin
          if (hf_rsp[PORT_ENGINE].status inside {TRS_ACQUIRED, TRS_ALLOCATED}) begin
            engines[e].tokens = int'(hf_rsp[PORT_ENGINE].fields.tokens);
            engines[e].owner  = hf_rsp[PORT_ENGINE].fields.owner;
            home_left         = '0;
            if (engines[e].forward && engines[e].shared) begin
              // Persistent read: only the owner token leaves, with the data
              if (engines[e].owner) begin
                home_left.tokens  = TOKEN_W'(engines[e].tokens - 1);
                engines[e].tokens = 1;
              end else begin
                engines[e].tokens = 0;
              end
            end else
            if (engines[e].forward) begin
            end else if (engines[e].shared && engines[e].owner && engines[e].tokens >= 2) begin
              // Read shared: one non-owner token leaves
              home_left.tokens  = TOKEN_W'(engines[e].tokens - 1);
              home_left.owner   = 1'b1;
              engines[e].tokens = 1;
              engines[e].owner  = 1'b0;
            end else if (engines[e].shared && !engines[e].owner) begin
              engines[e].tokens = 0;
            end
            engines[e].pending = hf_rsp[PORT_ENGINE].fields.write_pending;
            if (hf_rsp[PORT_ENGINE].fields.write_pending || engines[e].tokens == 0) begin
              engines[e].tokens = int'(hf_rsp[PORT_ENGINE].fields.tokens);
              engines[e].owner  = hf_rsp[PORT_ENGINE].fields.owner;
              engines[e].state  = ENG_RELEASE;
              engines[e].sent   = 1'b0;
            end else begin
              engines[e].state     = ENG_TAKE;
              engines[e].sent      = 1'b0;
              engines[e].cancelled = 1'b0;
              engines[e].left      = home_left;
            end
          end else begin
            // A forwarding entry that meets a tracker asks it to yield
            if (engines[e].forward && hf_rsp[PORT_ENGINE].status == TRS_BUSY
                && hf_rsp[PORT_ENGINE].agent.kind == AGK_TRACKER
                && int'(hf_rsp[PORT_ENGINE].agent.index) >= TRK_HOME_BASE && !yield_hold) begin
              count_yield++;
              yield_hold = 1'b1;
              yield_entry <= TRK_HOME_IDX_W'(int'(hf_rsp[PORT_ENGINE].agent.index) - TRK_HOME_BASE);
              yield_addr <= line_addr[engines[e].line];
            end
            engines[e].state = ENG_IDLE;
          end
        end
        ENG_TAKE: begin
          check(hf_rsp[PORT_ENGINE].status == TRS_OK, "engine write status");
          count_engine_take++;
          engines[e].state = ENG_HOLD;
          engines[e].due   = cycle + $urandom_range(10, 200);
        end
        ENG_RELEASE: begin
          check(hf_rsp[PORT_ENGINE].status inside {TRS_OK, TRS_FREED}, "engine release status");
          engines[e].state = ENG_IDLE;
        end
        default: fail("engine response with nothing outstanding");
      endcase
    end

    // Directed operations, else final lookups
    if (hf_rsp_valid[PORT_CHECK] && directed_on) begin
      directed_rsp  = hf_rsp[PORT_CHECK];
      directed_seen = 1'b1;
    end else if (hf_rsp_valid[PORT_CHECK]) begin
      int l;
      int home_tokens;
      bit home_owner;
      l = check_line;
      if (hf_rsp[PORT_CHECK].status == TRS_MISS) begin
        home_tokens = NUM_TOKENS;
        home_owner  = 1'b1;
      end else begin
        home_tokens = int'(hf_rsp[PORT_CHECK].fields.tokens);
        home_owner  = hf_rsp[PORT_CHECK].fields.owner;
        check(!hf_rsp[PORT_CHECK].fields.write_pending, $sformatf(
              "line %0d: write pending after the drain", l));
        check(hf_rsp[PORT_CHECK].agent.kind == AGK_NONE, $sformatf(
              "line %0d: agent %s %0d left bound after the drain",
              l,
              hf_rsp[PORT_CHECK].agent.kind.name(),
              hf_rsp[PORT_CHECK].agent.index
              ));
      end
      check(home_tokens + remote_total(l) == NUM_TOKENS, $sformatf(
            "line %0d: %0d tokens home and %0d away", l, home_tokens, remote_total(l)));
      check(home_owner != remote_has_owner(l), $sformatf("line %0d: owner token count", l));
      if (home_owner) begin
        check(memory[l] == latest[l], $sformatf("line %0d: memory stale at the end", l));
      end
      check_done = 1'b1;
    end

    // Remote sockets
    for (int i = 0; i < remote_reqs.size(); i++) begin
      if (remote_reqs[i].due <= cycle) begin
        remote_serve(remote_reqs[i]);
        remote_reqs.delete(i);
        break;
      end
    end

    // Remote evictions and stores
    if ((traffic_on || (evict_in_drain && !checking)) && $urandom_range(0, 999) < evict_pct) begin
      int l;
      int s;
      l = $urandom_range(0, num_lines - 1);
      s = $urandom_range(1, NUM_SOCKETS - 1);
      for (int k = 1; k < NUM_SOCKETS && remote_tokens[l][s] == 0; k++) begin
        s = 1 + (s % (NUM_SOCKETS - 1));
      end
      if (remote_tokens[l][s] > 0) begin
        count_evict++;
        send_home(l, s, remote_tokens[l][s], remote_owner[l][s], remote_owner[l][s],
                  8'(TRK_HOME_BASE), CLS_WB);
      end
    end
    if (traffic_on) begin
      int l;
      l = $urandom_range(0, num_lines - 1);
      for (int s = 1; s < NUM_SOCKETS; s++) begin
        if (remote_tokens[l][s] == NUM_TOKENS && $urandom_range(0, 3) == 0) begin
          latest[l]       = new_value();
          remote_dirty[l] = 1'b1;
        end
      end
    end

    // Dirty writebacks go to the sink now and then, which hands them to the
    // bridge only when a tracker holds the way
    if (sink_state == SINK_IDLE) begin
      for (int i = 0; i < flights.size(); i++) begin
        if (flights[i].due <= cycle && !flights[i].direct
            && flights[i].tokens.pkt.hdr.cls == CLS_WB && flights[i].tokens.pkt.hdr.dirty
            && $urandom_range(
                0, 99
            ) < sink_pct) begin
          sink_flight = flights[i];
          sink_state  = SINK_ACQUIRE;
          sink_sent   = 1'b0;
          sink_due    = cycle;
          flights.delete(i);
          break;
        end
      end
    end
    if (hf_rsp_valid[PORT_SINK]) begin
      int l;
      l         = sink_flight.line;
      sink_sent = 1'b0;
      unique case (sink_state)
        SINK_ACQUIRE: begin
          if (hf_rsp[PORT_SINK].status == TRS_BUSY
              && hf_rsp[PORT_SINK].agent.kind == AGK_TRACKER) begin
            count_sink_handed++;
            sink_flight.direct = 1'b1;
            sink_flight.due    = cycle;
            flights.push_front(sink_flight);
            sink_state = SINK_IDLE;
          end else if (hf_rsp[PORT_SINK].status inside {TRS_ACQUIRED, TRS_ALLOCATED}) begin
            count_sink++;
            check(hf_rsp[PORT_SINK].status == TRS_ACQUIRED, $sformatf(
                  "line %0d: writeback sunk into a new way", l));
            sink_fields = hf_rsp[PORT_SINK].fields;
            sink_fields.tokens = sink_fields.tokens + TOKEN_W'(sink_flight.tokens.pkt.hdr.tokens);
            sink_fields.owner = 1'b1;
            sink_fields.write_pending = 1'b1;
            flight_tokens[l] -= int'(sink_flight.tokens.pkt.hdr.tokens);
            flight_owner[l] = 1'b0;
            sink_state = SINK_RELEASE;
          end else begin
            check(hf_rsp[PORT_SINK].status == TRS_BUSY, $sformatf(
                  "line %0d: sink acquire %s", l, hf_rsp[PORT_SINK].status.name()));
            sink_due = cycle + 20;
          end
        end
        SINK_RELEASE: begin
          check(hf_rsp[PORT_SINK].status == TRS_OK, $sformatf(
                "line %0d: sink release %s", l, hf_rsp[PORT_SINK].status.name()));
          sink_state = SINK_WRITE;
          sink_due   = cycle + $urandom_range(sink_delay_min, sink_delay_max);
          if (sink_poke) begin
            victim_poke      <= 1'b1;
            victim_poke_addr <= line_addr[l];
          end
        end
        SINK_CLEAR: begin
          if (hf_rsp[PORT_SINK].status == TRS_ACQUIRED) begin
            sink_fields = hf_rsp[PORT_SINK].fields;
            sink_fields.write_pending = 1'b0;
            sink_state = SINK_CLEAR_RELEASE;
          end else begin
            check(hf_rsp[PORT_SINK].status == TRS_BUSY, $sformatf(
                  "line %0d: sink clear %s", l, hf_rsp[PORT_SINK].status.name()));
            sink_due = cycle + 20;
          end
        end
        SINK_CLEAR_RELEASE: begin
          check(hf_rsp[PORT_SINK].status inside {TRS_OK, TRS_FREED}, $sformatf(
                "line %0d: sink clear release %s", l, hf_rsp[PORT_SINK].status.name()));
          sink_state = SINK_IDLE;
        end
        default: fail("sink answer with nothing outstanding");
      endcase
    end
    if (sink_state == SINK_WRITE && sink_due <= cycle
        && snoop_state[sink_flight.line] != SNP_SENT) begin
      memory[sink_flight.line] = sink_flight.tokens.pkt.data;
      sink_state = SINK_CLEAR;
      sink_due = cycle;
    end
    if (!sink_sent && !sink_req_busy && sink_due <= cycle
        && sink_state inside {SINK_ACQUIRE, SINK_RELEASE, SINK_CLEAR, SINK_CLEAR_RELEASE}) begin
      sink_sent     = 1'b1;
      sink_req_busy = 1'b1;
      sink_req <= '{
          op: (sink_state inside {SINK_ACQUIRE, SINK_CLEAR}) ? TOP_ACQUIRE : TOP_RELEASE,
          addr: line_addr[sink_flight.line],
          id: 8'(200),
          agent: SINK_AGENT,
          fields: sink_fields
      };
    end

    // Tokens in flight to the bridge
    if (!tokens_hold) begin
      for (int i = 0; i < flights.size(); i++) begin
        if (flights[i].due <= cycle) begin
          tokens <= flights[i].tokens;
          tokens_hold = 1'b1;
          flight_tokens[flights[i].line] -= int'(flights[i].tokens.pkt.hdr.tokens);
          if (flights[i].tokens.pkt.hdr.owner) begin
            flight_owner[flights[i].line] = 1'b0;
          end
          flights.delete(i);
          break;
        end
      end
    end

    // Writes to the local home wait while it holds the line for a snoop
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].due <= cycle && snoop_state[writes[i].line] != SNP_SENT) begin
        memory[writes[i].line] = writes[i].data;
        home_write_done_valid <= 1'b1;
        home_write_done_entry <= TRK_IDX_W'(writes[i].entry);
        writes.delete(i);
        break;
      end
    end

    // Engine slots
    for (int e = 0; e < ENGINE_SLOTS; e++) begin
      unique case (engines[e].state)
        ENG_IDLE: begin
          int l;
          // Lines that another socket holds are forwarded from often
          l = other_line();
          if (l < 0 || engine_of(l) >= 0 || $urandom_range(0, 99) >= FORWARD_PCT) begin
            l = ($urandom_range(0, 999) < engine_pct) ? $urandom_range(0, num_lines - 1) : -1;
          end
          if (race_line >= 0 && !engine_req_busy) begin
            l         = race_line;
            race_line = -1;
          end
          if (traffic_on && !engine_req_busy && l >= 0) begin
            int s;
            s = active_socket(l);
            // Transient requests are ignored while the table holds the line,
            // and another socket's active request is forwarded to
            if (engine_of(l) < 0 && s != 0) begin
              engines[e].state   = ENG_ACQUIRE;
              engines[e].line    = l;
              engines[e].forward = (s > 0);
              engines[e].dest    = s;
              engines[e].shared  = (s > 0) ? !pt_write[l][s] : $urandom_range(0, 1);
              engine_req_busy    = 1'b1;
              engine_req <= '{
                  op: TOP_ACQUIRE,
                  addr: line_addr[l],
                  id: 8'(e),
                  agent: '{kind: AGK_ENGINE, index: 8'(e)},
                  fields: '0
              };
            end
          end
        end
        ENG_TAKE: begin
          if (!engines[e].sent && !engine_req_busy) begin
            engines[e].sent = 1'b1;
            engine_req_busy = 1'b1;
            engine_req <= '{
                op: TOP_WRITE,
                addr: line_addr[engines[e].line],
                id: 8'(e),
                agent: '{kind: AGK_ENGINE, index: 8'(e)},
                fields: engines[e].left
            };
          end
        end
        ENG_HOLD: begin
          // The read completes once the local home is not serving a snoop
          if (engines[e].due <= cycle && snoop_state[engines[e].line] != SNP_SENT
              && !engine_req_busy) begin
            int l;
            tsy_hf_fields_t fields;
            l      = engines[e].line;
            fields = engines[e].left;
            if (engines[e].cancelled) begin
              fields.tokens = fields.tokens + TOKEN_W'(engines[e].tokens);
              fields.owner  = fields.owner || engines[e].owner;
            end else begin
              int s;
              s = engines[e].forward ? engines[e].dest : $urandom_range(1, NUM_SOCKETS - 1);
              if (engines[e].owner) begin
                check(memory[l] == latest[l], $sformatf(
                      "line %0d: owner token leaves the home with stale memory", l));
                remote_owner[l][s] = 1'b1;
                remote_dirty[l]    = 1'b0;
              end
              remote_tokens[l][s] += engines[e].tokens;
            end
            engines[e].state = ENG_RELEASE;
            engines[e].sent  = 1'b1;
            engine_req_busy  = 1'b1;
            engine_req <= '{
                op: TOP_RELEASE,
                addr: line_addr[l],
                id: 8'(e),
                agent: '{kind: AGK_ENGINE, index: 8'(e)},
                fields: fields
            };
          end
        end
        ENG_RELEASE: begin
          if (!engines[e].sent && !engine_req_busy) begin
            tsy_hf_fields_t fields;
            fields.tokens        = TOKEN_W'(engines[e].tokens);
            fields.owner         = engines[e].owner;
            fields.write_pending = engines[e].pending;
            engines[e].sent      = 1'b1;
            engine_req_busy      = 1'b1;
            engine_req <= '{
                op: TOP_RELEASE,
                addr: line_addr[engines[e].line],
                id: 8'(e),
                agent: '{kind: AGK_ENGINE, index: 8'(e)},
                fields: fields
            };
          end
        end
        default: begin
        end
      endcase
    end

    // Local home snoops, at most one per line and within the credits
    if (traffic_on && $urandom_range(0, 99) < snoop_pct) begin
      int l;
      l = $urandom_range(0, num_lines - 1);
      if (snoop_state[l] == SNP_IDLE) begin
        queue_snoop(l, $urandom_range(0, 1));
      end
    end
    for (int l = 0; l < num_lines; l++) begin
      if (snoop_state[l] == SNP_WAIT && snoop_due[l] <= cycle && !resend_hold) begin
        snoop_state[l] = SNP_QUEUED;
        snoop_queue.push_back(l);
      end
    end
    if (!snoop_hold && snoop_queue.size() > 0 && snoops_out < SNOOP_CREDITS) begin
      int l;
      l              = snoop_queue.pop_front();
      snoop_state[l] = SNP_SENT;
      snoops_out++;
      snoop_hold = 1'b1;
      home_snoop.txn    <= TXN_ID_W'(l);
      home_snoop.opcode <= snoop_unique[l] ? MSNP_HOME_UNIQUE : MSNP_HOME_SHARED;
      home_snoop.addr   <= line_addr[l];
    end

    home_snoop_valid <= snoop_hold;
    tokens_valid     <= tokens_hold;
    engine_req_valid <= engine_req_busy;
    sink_req_valid   <= sink_req_busy;
    check_req_valid  <= check_pending;
    home_rsp_ready   <= ($urandom_range(0, 99) < ready_pct);
    home_data_ready  <= ($urandom_range(0, 99) < ready_pct);
    inject_req_ready <= ($urandom_range(0, 99) < ready_pct);
    cancel_ready     <= ($urandom_range(0, 99) < ready_pct);
    home_write_ready <= ($urandom_range(0, 99) < ready_pct);
    yield_valid      <= yield_hold;
    pact_open        <= ($urandom_range(0, 99) < table_ready_pct);
    pdeact_ready     <= ($urandom_range(0, 99) < table_ready_pct);
    query_ready      <= ($urandom_range(0, 99) < table_ready_pct);
    lookup_ready     <= ($urandom_range(0, 99) < table_ready_pct);
    kick_ready       <= ($urandom_range(0, 99) < ready_pct);
    recall_ready     <= ($urandom_range(0, 99) < table_ready_pct);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      home_write_done_valid <= 1'b0;
      drive_cycle();
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Every entry held by retried snoops and a recall, then a snoop for
  // another line sent ahead of their re-sends
  task automatic fill_with_retries();
    int     lines     [$];
    int     recall_l;
    int     new_l;
    int     waited;
    bit     all_waiting;
    traffic_on = 1'b0;
    deaf_all   = 1'b0;
    while (engine_req_busy || engines.sum() with (int'(item.state != ENG_IDLE)) != 0
           || flights.size() != 0 || !idle) begin
      @(posedge clk);
    end
    for (int l = 0; l < num_lines; l++) begin
      if (remote_total(l) > 0) begin
        lines.push_back(l);
      end
    end
    if (lines.size() < TRK_SNOOP_RSV + 1) begin
      fail($sformatf("%0d lines with tokens away, too few to fill the entries", lines.size()));
      return;
    end

    // Recall of a line whose holders do not forward yet
    recall_l               = lines[0];
    forward_hold[recall_l] = 1'b1;
    poke_line              = recall_l;
    waited                 = 0;
    while (u_dut.entry_recall == '0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(u_dut.entry_recall != '0, "no recall entry taken");

    // Unique snoops of lines that another socket holds persistently
    resend_hold = 1'b1;
    for (int k = 1; k < TRK_SNOOP_RSV; k++) begin
      int l;
      int o;
      l = lines[k];
      o = $urandom_range(1, NUM_SOCKETS - 1);
      count_other++;
      pt_valid[l][o]    = 1'b1;
      pt_write[l][o]    = 1'b1;
      pt_marked[l][o]   = 1'b0;
      pt_until[l][o]    = cycle + 6000;
      queue_snoop(l, 1'b1);
    end
    // Snoops leave the last entry to tokens, so the last snoop can be
    // retried without an entry
    waited = 0;
    all_waiting = 1'b0;
    while (!all_waiting && waited < 4000) begin
      @(posedge clk);
      waited++;
      all_waiting = ($countones(u_dut.entry_busy) >= TRK_SNOOP_RSV - 1);
      for (int k = 1; k < TRK_SNOOP_RSV; k++) begin
        all_waiting &= (snoop_state[lines[k]] == SNP_WAIT);
      end
    end
    check(all_waiting, "entries not held by retried snoops and the recall");

    // A new line, sent ahead of the re-sends
    new_l = -1;
    for (int l = 0; l < num_lines; l++) begin
      bit used;
      used = 1'b0;
      for (int k = 0; k < TRK_SNOOP_RSV; k++) begin
        used |= (lines[k] == l);
      end
      if (!used && new_l < 0) begin
        new_l = l;
      end
    end
    queue_snoop(new_l, $urandom_range(0, 1));
    waited = 0;
    while (snoop_state[new_l] inside {SNP_QUEUED, SNP_SENT} && waited < REFUSE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (snoop_state[new_l] == SNP_WAIT && $countones(u_dut.entry_busy) >= TRK_SNOOP_RSV - 1) begin
      count_refused++;
    end
    check(snoop_state[new_l] == SNP_WAIT, $sformatf(
          "line %0d: snoop not retried within %0d cycles while every entry is held",
          new_l,
          REFUSE_LIMIT
          ));

    resend_hold            = 1'b0;
    forward_hold[recall_l] = 1'b0;
  endtask

  // ===========================================================================
  // Directed recall cases
  // ===========================================================================

  task automatic port_op(input tsy_tag_op_e op, input int l, input tsy_hf_fields_t fields,
                         output tsy_hf_rsp_t rsp);
    directed_seen = 1'b0;
    directed_on   = 1'b1;
    check_req     = '{op: op, addr: line_addr[l], id: 8'(l), agent: PARK_AGENT, fields: fields};
    check_pending = 1'b1;
    while (!directed_seen) @(posedge clk);
    rsp         = directed_rsp;
    directed_on = 1'b0;
  endtask

  // Take a new way for the line. Unless it is held, all eight tokens then
  // leave for socket s, as an engine answer would send them.
  task automatic park(int l, bit hold, int s, int way);
    tsy_hf_rsp_t rsp;
    port_op(TOP_ACQUIRE, l, '0, rsp);
    check(rsp.status == TRS_ALLOCATED, $sformatf("line %0d: park acquire %s", l, rsp.status.name()));
    if (way >= 0) begin
      check(int'(rsp.way) == way, $sformatf("line %0d: parked in way %0d", l, rsp.way));
    end
    if (!hold) begin
      remote_tokens[l][s] = NUM_TOKENS;
      remote_owner[l][s]  = 1'b1;
      port_op(TOP_RELEASE, l, '0, rsp);
      check(rsp.status == TRS_OK, $sformatf("line %0d: park release %s", l, rsp.status.name()));
    end
  endtask

  task automatic unpark(int l);
    tsy_hf_rsp_t    rsp;
    tsy_hf_fields_t fields;
    fields        = '0;
    fields.tokens = TOKEN_W'(NUM_TOKENS);
    fields.owner  = 1'b1;
    port_op(TOP_RELEASE, l, fields, rsp);
    check(rsp.status == TRS_FREED, $sformatf("line %0d: unpark %s", l, rsp.status.name()));
  endtask

  function automatic int recall_pslots_held();
    int held;
    held = 0;
    for (int i = 0; i < PT_SLOTS; i++) begin
      held += (slot_line[i] >= 0 && slot_recall[i]);
    end
    return held;
  endfunction

  // Four recalls queued, then an escalation, which must find a slot at once
  task automatic recall_queue();
    int     esc_l;
    int     row;
    int     waited;
    longint ask_cycle;
    for (int l = 0; l < 5; l++) begin
      park(l, 1'b0, 1 + l, -1);
    end
    esc_l        = 4;
    deaf[esc_l]  = 1'b1;
    for (int l = 0; l < 4; l++) begin
      forward_hold[l] = 1'b1;
      poke_line       = l;
      repeat (2) @(posedge clk);
    end

    // The recall slot and two persistent slots, and the fourth recall waits
    waited = 0;
    while (!(recall_line >= 0 && recall_pslots_held() == tsy_trk_home_pkg::HOME_RECALL_PSLOTS) && waited < 600) begin
      @(posedge clk);
      waited++;
    end
    check(recall_line >= 0 && recall_pslots_held() == tsy_trk_home_pkg::HOME_RECALL_PSLOTS, $sformatf(
          "recalls hold the recall slot %0d and %0d persistent slots, not three slots",
          recall_line >= 0,
          recall_pslots_held()
          ));
    check($countones(u_dut.entry_recall) == 4, $sformatf(
          "%0d recall entries instead of four", $countones(u_dut.entry_recall)));

    // A unique snoop that nobody answers escalates
    queue_snoop(esc_l, 1'b1);
    row    = -1;
    waited = 0;
    while (row < 0 && waited < 20 * int'(req_timeout)) begin
      @(posedge clk);
      waited++;
      for (int e = 0; e < TRK_SNOOP_RSV; e++) begin
        if (u_dut.entry_busy[e] && u_dut.entry_addr[e] == line_addr[esc_l]
            && u_dut.entry_pact[e]) begin
          row = e;
        end
      end
    end
    check(row >= 0, $sformatf("line %0d: no escalation asked for a slot", esc_l));
    if (row >= 0) begin
      ask_cycle = cycle;
      while (entry_phase[row] inside {tsy_trk_home_pkg::PP_ACT, tsy_trk_home_pkg::PP_ACT_WAIT}
             && cycle - ask_cycle < 10 * SLOT_WAIT_LIMIT) begin
        @(posedge clk);
      end
      $display("escalation waited %0d cycles for its slot", cycle - ask_cycle);
      check(cycle - ask_cycle <= SLOT_WAIT_LIMIT, $sformatf(
            "line %0d: escalation waited %0d cycles for a slot while four recalls queued",
            esc_l,
            cycle - ask_cycle
            ));
      check(recall_pslots_held() == tsy_trk_home_pkg::HOME_RECALL_PSLOTS && recall_line >= 0,
            "a recall gave its slot up before the escalation was served");
    end
    for (int l = 0; l < 4; l++) begin
      forward_hold[l] = 1'b0;
    end
  endtask

  // The same set found full twice while its first victim's recall runs.
  // Lines 0 to 17 lie in set S and lines 18 to 34 in set T of the same bank,
  // and line 35 in another bank. S keeps ways 1 and 2 unbound and T way 0, so
  // the bank's round-robin victim pointer comes back to way 1 after T names
  // way 0.
  task automatic recall_rename();
    tsy_hf_rsp_t rsp;
    int          named;
    // A recall that stays active in the recall slot
    park(35, 1'b0, 1, -1);
    forward_hold[35] = 1'b1;
    poke_line        = 35;
    repeat (100) @(posedge clk);
    check(recall_line == 35, "no recall holds the recall slot");

    // The victims' holders do not forward, so their recalls stay active
    for (int l = 0; l < 16; l++) begin
      park(l, !(l inside {1, 2}), 1 + l % 7, l);
    end
    for (int l = 18; l < 34; l++) begin
      park(l, l != 18, 4, l - 18);
    end
    forward_hold[1]  = 1'b1;
    forward_hold[2]  = 1'b1;
    forward_hold[18] = 1'b1;

    port_op(TOP_ACQUIRE, 16, '0, rsp);
    check(rsp.status == TRS_SET_FULL && rsp.addr == line_addr[1], $sformatf(
          "first allocation in the full set: %s line %h", rsp.status.name(), rsp.addr));
    repeat (60) @(posedge clk);
    port_op(TOP_ACQUIRE, 34, '0, rsp);
    check(rsp.status == TRS_SET_FULL && rsp.addr == line_addr[18], $sformatf(
          "allocation in the other set: %s line %h", rsp.status.name(), rsp.addr));
    repeat (60) @(posedge clk);
    port_op(TOP_ACQUIRE, 17, '0, rsp);
    named = (rsp.status == TRS_SET_FULL) ? line_of(rsp.addr) : -1;
    $display("second allocation in the full set: %s, line %0d", rsp.status.name(), named);
    check(rsp.status == TRS_SET_FULL && named != 1, $sformatf(
          "second allocation in the full set names line %0d, not another victim", named));

    if (rsp.status inside {TRS_ALLOCATED, TRS_ACQUIRED}) begin
      unpark(17);
    end
    forward_hold[1]  = 1'b0;
    forward_hold[2]  = 1'b0;
    forward_hold[18] = 1'b0;
    forward_hold[35] = 1'b0;
    for (int l = 0; l < 34; l++) begin
      if (!(l inside {1, 2, 16, 17, 18})) begin
        unpark(l);
      end
    end
  endtask

  // ===========================================================================
  // Directed home snoop cases
  // ===========================================================================

  function automatic int entry_of(int l);
    for (int e = 0; e < TRK_SNOOP_RSV; e++) begin
      if (u_dut.entry_busy[e] && u_dut.entry_addr[e] == line_addr[l]) begin
        return e;
      end
    end
    return -1;
  endfunction

  // Engine entry 0 forwards line l to socket s, as for its active request
  task automatic engine_forward(int l, int s);
    while (engine_req_busy) @(posedge clk);
    engines[0].state   = ENG_ACQUIRE;
    engines[0].line    = l;
    engines[0].forward = 1'b1;
    engines[0].dest    = s;
    engines[0].shared  = !pt_write[l][s];
    engine_req_busy    = 1'b1;
    engine_req <= '{
        op: TOP_ACQUIRE,
        addr: line_addr[l],
        id: 8'(0),
        agent: '{kind: AGK_ENGINE, index: 8'(0)},
        fields: '0
    };
  endtask

  // A shared snoop answered from the filter, a token that lands while its
  // entry releases the line, and another socket's persistent request whose
  // engine entry takes the owner token before the entry binds the line
  // again. The entry then holds a token but no snoop, so it must release
  // without a broadcast or an activation of its own.
  task automatic rebind_after_answer(bit other_write);
    tsy_hf_rsp_t                           rsp;
    tsy_hf_fields_t                        fields;
    tsy_trk_home_pkg::tsy_trk_home_state_e last;
    int                                    l;
    int                                    o;
    int                                    row;
    int                                    waited;
    bit                                    rebound;
    l          = 0;
    o          = 5;
    traffic_on = 1'b0;

    // Six tokens and the owner token home, one token each at sockets 1 and 7
    port_op(TOP_ACQUIRE, l, '0, rsp);
    check(rsp.status == TRS_ALLOCATED, $sformatf("line %0d: acquire %s", l, rsp.status.name()));
    fields        = '0;
    fields.tokens = TOKEN_W'(NUM_TOKENS - 2);
    fields.owner  = 1'b1;
    port_op(TOP_RELEASE, l, fields, rsp);
    check(rsp.status == TRS_OK, $sformatf("line %0d: release %s", l, rsp.status.name()));
    remote_tokens[l][1] = 1;
    remote_tokens[l][7] = 1;

    // Shared snoop, answered at once
    queue_snoop(l, 1'b0);
    row    = -1;
    waited = 0;
    while (!(row >= 0 && entry_state[row] == tsy_trk_home_pkg::HS_RELEASE) && waited < 500) begin
      @(posedge clk);
      waited++;
      row = entry_of(l);
    end
    check(row >= 0 && entry_state[row] == tsy_trk_home_pkg::HS_RELEASE, $sformatf(
          "line %0d: no entry released the line after the snoop", l));
    if (row < 0) begin
      return;
    end

    // Socket 1's token heads home, and socket o activates a request
    send_home(l, 1, 1, 1'b0, 1'b0, 8'(TRK_HOME_BASE), CLS_WB);
    count_other++;
    pt_valid[l][o]  = 1'b1;
    pt_write[l][o]  = other_write;
    pt_marked[l][o] = 1'b0;
    pt_until[l][o]  = cycle + 4000;
    if (other_write) begin
      // Socket 7 passes its token on to the active write
      remote_tokens[l][7] = 0;
      remote_tokens[l][o] = 1;
    end
    while (entry_state[row] == tsy_trk_home_pkg::HS_RELEASE) @(posedge clk);
    engine_forward(l, o);

    // The token binds the entry again after the release, and the engine
    // entry holds the line by then
    rebound = 1'b0;
    last    = entry_state[row];
    waited  = 0;
    while (engines[0].state != ENG_IDLE && waited < 1000) begin
      @(posedge clk);
      waited++;
      if (last == tsy_trk_home_pkg::HS_REL_WAIT && entry_state[row] == tsy_trk_home_pkg::HS_ACQUIRE
          && u_dut.entry_addr[row] == line_addr[l]) begin
        rebound = 1'b1;
      end
      last = entry_state[row];
    end
    check(rebound, $sformatf("line %0d: the token did not bind the entry again", l));
    check(count_engine_take == 1 && remote_owner[l][o], $sformatf(
          "line %0d: socket %0d did not get the owner token ahead of the entry", l, o));
    check(count_shared == 1 && count_retry == 0, $sformatf(
          "line %0d: %0d shared answers and %0d retries to the one snoop", l, count_shared,
          count_retry));

    // Engines forward to the active request from here on, so a write
    // collects every token and stores. The request ends 100 cycles after it
    // has done so, or after a read holds the owner token, as its local
    // requests are served.
    traffic_on = 1'b1;
    waited     = 0;
    while ((pt_valid[l][o] || !idle) && waited < 6000) begin
      @(posedge clk);
      waited++;
      if ((other_write ? remote_dirty[l] : remote_owner[l][o]) && pt_until[l][o] > cycle + 100)
          begin
        pt_until[l][o] = cycle + 100;
      end
    end
    check(count_bcast == 0 && count_pact == 0, $sformatf(
          "line %0d: %0d broadcasts and %0d activations with no snoop of the line open", l,
          count_bcast, count_pact));
    check(!pt_valid[l][o] && idle, $sformatf(
          "line %0d: home path still busy after the other request ended", l));
    if (other_write) begin
      check(remote_dirty[l], $sformatf("line %0d: socket %0d never stored", l, o));
    end
  endtask

  // A recall given up because another agent holds the way, with a token
  // that reached the recall entry before the acquire answer. The entry then
  // binds the way for that token alone, with no snoop and no recall to
  // serve, so it must release at once.
  task automatic recall_given_up();
    tsy_hf_rsp_t rsp;
    int          l;
    int          row;
    int          waited;
    bit          kept;
    l          = 0;
    traffic_on = 1'b0;

    // Socket 1 holds every token, and the check port holds the way
    park(l, 1'b0, 1, -1);
    port_op(TOP_ACQUIRE, l, '0, rsp);
    check(rsp.status == TRS_ACQUIRED, $sformatf("line %0d: hold %s", l, rsp.status.name()));

    // The line is named as a victim, and one token heads home
    poke_line = l;
    row       = -1;
    waited    = 0;
    while (row < 0 && waited < 100) begin
      @(posedge clk);
      waited++;
      row = entry_of(l);
    end
    check(row >= 0 && u_dut.entry_recall[row], $sformatf("line %0d: no recall started", l));
    if (row < 0) begin
      return;
    end
    send_home(l, 1, 1, 1'b0, 1'b0, 8'(TRK_HOME_BASE), CLS_WB);

    // The recall is given up and the entry keeps the token
    waited = 0;
    while (count_recall_bound == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    kept = u_dut.entry_busy[row] && (u_dut.entry_addr[row] == line_addr[l])
           && (flights.size() == 0) && !tokens_hold;
    check(count_recall_bound == 1 && kept, $sformatf(
          "line %0d: recall not given up with the token in its entry", l));

    // The way comes free, and the entry must bind it, release and go
    repeat (50) @(posedge clk);
    port_op(TOP_RELEASE, l, '0, rsp);
    check(rsp.status == TRS_OK, $sformatf("line %0d: hold release %s", l, rsp.status.name()));
    waited = 0;
    while (!idle && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(idle, $sformatf("line %0d: home path still busy %0d cycles after the way came free", l,
          waited));
    check(count_bcast == 0 && count_pact == 0, $sformatf(
          "line %0d: %0d broadcasts and %0d activations with no snoop or recall open", l,
          count_bcast, count_pact));
  endtask

  function automatic bit drained();
    if (snoops_out != 0 || snoop_queue.size() != 0) return 1'b0;
    for (int l = 0; l < num_lines; l++) begin
      if (snoop_state[l] != SNP_IDLE) return 1'b0;
    end
    for (int e = 0; e < ENGINE_SLOTS; e++) begin
      if (engines[e].state != ENG_IDLE) return 1'b0;
    end
    return remote_reqs.size() == 0 && flights.size() == 0 && writes.size() == 0
           && sink_state == SINK_IDLE
           && lookups.size() == 0 && queries.size() == 0 && !tokens_hold && !snoop_hold
           && !yield_hold && idle;
  endfunction

  // Counts that the final checks of the test ask for. Traffic runs on past
  // its window until they are reached or the limit is hit.
  function automatic bit goals_reached();
    int distinct;
    bit reached;
    reached = (count_shared + count_unique + count_data > 0) && (count_bcast > 0);
    case (test_name)
      "set_full":          reached &= (count_set_full > 0) && (count_recall_act > 0);
      "recall":            reached &= (count_recall_one > 0) && (count_recall_several > 0)
                                      && (count_recall_dirty > 0);
      "recall_race":       reached &= (count_recall_bound > 0) && (count_recall_yield > 0);
      "recall_slow_write": reached &= (count_recall_dirty > 0) && (count_recall_overlap > 0);
      "recall_sink":       reached &= (count_recall_pending > 0) && (count_sink > 0);
      "escalate":          reached &= (count_pact > 0);
      "persist":           reached &= (count_pact > 0) && (count_kick > 0)
                                      && (count_yield_taken > 0) && (count_marked > 0);
      default:             ;
    endcase
    if (recall_all) begin
      distinct = 0;
      for (int l = 0; l < num_lines; l++) begin
        distinct += recalled[l];
      end
      reached &= (distinct >= HF_WAYS);
    end
    return reached;
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    checking = 1'b0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));

    num_lines              = 12;
    traffic_cycles         = 4000;
    traffic_limit          = 20000;
    ready_pct              = 90;
    snoop_pct              = 20;
    engine_pct             = 20;
    evict_pct              = 10;
    remote_delay_max       = 60;
    flight_delay_max       = 40;
    write_delay_min        = 4;
    write_delay_max        = 60;
    req_timeout            = 300;
    line_stride            = 37;
    evict_in_drain         = 1'b0;
    other_pct              = 0;
    deaf_pct               = 0;
    warmup_cycles          = 0;
    deaf_all               = 1'b0;
    sink_pct               = 0;
    sink_delay_min         = 4;
    sink_delay_max         = 60;
    recall_all             = 1'b0;
    recall_races           = 1'b0;
    sink_poke              = 1'b0;
    resend_hold            = 1'b0;
    poke_line              = -1;
    race_line              = -1;
    entry_recall_yielded_q = '0;
    unique case (test_name)
      "random": begin
      end
      "stall": begin
        ready_pct = 30;
      end
      "timeout": begin
        // Answers slower than the timeout, so requests go out again and
        // tokens reach entries that have finished
        req_timeout      = 40;
        remote_delay_max = 150;
        flight_delay_max = 120;
      end
      "set_full": begin
        // Every line in one filter set, so acquires find the set full
        num_lines      = 20;
        line_stride    = ONE_SET_STRIDE;
        engine_pct     = 200;
        snoop_pct      = 3;
        evict_pct      = 2;
        evict_in_drain = 1'b1;
      end
      "recall": begin
        // Every line in one set, with the tokens of most of them at remote
        // sockets that answer no broadcast, so only recalls free a way
        num_lines      = 20;
        line_stride    = ONE_SET_STRIDE;
        warmup_cycles  = 4000;
        engine_pct     = 300;
        snoop_pct      = 4;
        evict_pct      = 2;
        evict_in_drain = 1'b1;
      end
      "recall_race": begin
        // Recalls meet engine entries on the victim, other sockets'
        // persistent requests and transient broadcasts of the same line
        num_lines      = 20;
        line_stride    = ONE_SET_STRIDE;
        engine_pct     = 300;
        snoop_pct      = 5;
        evict_pct      = 2;
        other_pct      = 40;
        evict_in_drain = 1'b1;
        req_timeout    = 600;
        recall_races   = 1'b1;
      end
      "recall_sink": begin
        // Writebacks sit long in the sink, so victims are often write-pending
        num_lines      = 20;
        line_stride    = ONE_SET_STRIDE;
        engine_pct     = 300;
        snoop_pct      = 4;
        evict_pct      = 40;
        evict_in_drain = 1'b1;
        warmup_cycles  = 4000;
        sink_pct       = 100;
        sink_delay_min = 1000;
        sink_delay_max = 3000;
        sink_poke      = 1'b1;
      end
      "recall_slow_write": begin
        // Home writes take longer than a recall, so the next recall must
        // start while the last one's dirty data is still being written
        num_lines       = 20;
        line_stride     = ONE_SET_STRIDE;
        warmup_cycles   = 4000;
        engine_pct      = 300;
        snoop_pct       = 4;
        evict_pct       = 2;
        evict_in_drain  = 1'b1;
        write_delay_min = 1000;
        write_delay_max = 1500;
      end
      "recall_all": begin
        // More lines of one set than ways, every one of them wanted, so
        // every way of the set is recalled in turn
        num_lines      = 32;
        line_stride    = ONE_SET_STRIDE;
        engine_pct     = 600;
        snoop_pct      = 8;
        evict_pct      = 1;
        evict_in_drain = 1'b1;
        recall_all     = 1'b1;
        traffic_limit  = 60000;
      end
      "escalate": begin
        // Tokens go out to the remote sockets first, which then answer no
        // broadcast, so every request that needs them escalates
        warmup_cycles = 4000;
        engine_pct    = 60;
        evict_pct     = 3;
      end
      "persist": begin
        // Other sockets' persistent requests, forwarding entries that meet
        // the tracker, and remote sockets that answer no broadcast
        other_pct   = 30;
        deaf_pct    = 30;
        evict_pct   = 10;
        // A timeout well above the yield limit, so that only the yield
        // itself can release a collecting entry in time
        req_timeout = 1000;
      end
      "recall_queue", "recall_rename": begin
        // Directed cases on lines parked by the testbench, with no traffic
        num_lines      = (test_name == "recall_rename") ? 36 : 8;
        engine_pct     = 0;
        snoop_pct      = 0;
        evict_pct      = 0;
        traffic_cycles = 0;
        traffic_limit  = 0;
        ready_pct      = 100;
        req_timeout    = 40;
      end
      "rebind_read", "rebind_write", "recall_given_up": begin
        // Directed case with no traffic
        num_lines        = 4;
        engine_pct       = 0;
        snoop_pct        = 0;
        evict_pct        = 0;
        traffic_cycles   = 0;
        traffic_limit    = 0;
        ready_pct        = 100;
        flight_delay_max = 2;
      end
      "full_retry": begin
        // Tokens go out first, then every entry is filled as in
        // fill_with_retries
        num_lines      = 32;
        warmup_cycles  = 4000;
        engine_pct     = 300;
        snoop_pct      = 0;
        evict_pct      = 0;
        traffic_cycles = 0;
        traffic_limit  = 0;
      end
      "crowd": begin
        // More lines than entries, so snoops and stray tokens wait for one
        num_lines  = 28;
        snoop_pct  = 60;
        evict_pct  = 40;
        engine_pct = 40;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
    void'($value$plusargs("traffic=%d", traffic_cycles));
    table_ready_pct       = ready_pct;

    socket_id             = '0;
    rst_n                 = 1'b0;
    home_snoop_valid      = 1'b0;
    home_snoop            = '0;
    tokens_valid          = 1'b0;
    tokens                = '0;
    home_rsp_ready        = 1'b0;
    home_data_ready       = 1'b0;
    inject_req_ready      = 1'b0;
    cancel_ready          = 1'b0;
    home_write_ready      = 1'b0;
    home_write_done_valid = 1'b0;
    home_write_done_entry = '0;
    engine_req_valid      = 1'b0;
    engine_req            = '0;
    check_req_valid       = 1'b0;
    check_req             = '0;
    engine_req_busy       = 1'b0;
    sink_req_valid        = 1'b0;
    sink_req              = '0;
    victim_poke           = 1'b0;
    victim_poke_addr      = '0;
    sink_req_busy         = 1'b0;
    sink_state            = SINK_IDLE;
    sink_sent             = 1'b0;
    sink_fields           = '0;
    check_pending         = 1'b0;
    directed_on           = 1'b0;
    directed_seen         = 1'b0;
    tokens_hold           = 1'b0;
    snoop_hold            = 1'b0;
    snoops_out            = 0;
    traffic_on            = 1'b0;
    yield_hold            = 1'b0;
    yield_valid           = 1'b0;
    yield_entry           = '0;
    yield_addr            = '0;
    slot_busy             = '0;
    pact_open             = 1'b0;
    pdeact_ready          = 1'b0;
    query_ready           = 1'b0;
    lookup_ready          = 1'b0;
    kick_ready            = 1'b0;
    recall_ready          = 1'b0;
    recall_line           = -1;
    recall_last           = -1;
    lookup_result_valid   = 1'b0;
    lookup_active         = 1'b0;
    lookup_socket         = '0;
    lookup_slot           = '0;
    lookup_write          = 1'b0;
    query_result_valid    = 1'b0;
    query_marked          = 1'b0;
    for (int i = 0; i < PT_SLOTS; i++) begin
      slot_line[i]   = -1;
      slot_recall[i] = 1'b0;
    end
    for (int e = 0; e < TRK_SNOOP_RSV; e++) begin
      yield_due[e] = 0;
    end

    for (int l = 0; l < MAX_LINES; l++) begin
      // Lines of this socket spread over the banks and sets
      line_addr[l]      = addr_t'(64'h40000 + l * line_stride);
      if (test_name == "recall_rename") begin
        line_addr[l] = addr_t'(64'h40000 + (l % 18) * ONE_SET_STRIDE + (l / 18) * HF_BANKS);
        if (l == 35) begin
          line_addr[l] = addr_t'(64'h40001);
        end
      end
      latest[l]         = new_value();
      memory[l]         = latest[l];
      remote_dirty[l]   = 1'b0;
      flight_tokens[l]  = 0;
      flight_owner[l]   = 1'b0;
      snoop_state[l]    = SNP_IDLE;
      snoop_unique[l]   = 1'b0;
      snoop_due[l]      = 0;
      deaf[l]           = ($urandom_range(0, 99) < deaf_pct);
      other_seen[l]     = -KICK_SLACK - 1;
      request_pacts[l]  = 0;
      request_bcasts[l] = 0;
      request_start[l]  = 0;
      waiting_grant[l]  = 1'b0;
      recalled[l]       = 1'b0;
      forward_hold[l]   = 1'b0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        remote_tokens[l][s] = 0;
        remote_owner[l][s]  = 1'b0;
        pt_valid[l][s]      = 1'b0;
        pt_write[l][s]      = 1'b0;
        pt_marked[l][s]     = 1'b0;
        pt_mark_time[l][s]  = 0;
        pt_until[l][s]      = 0;
      end
    end
    for (int e = 0; e < ENGINE_SLOTS; e++) begin
      engines[e].state   = ENG_IDLE;
      engines[e].line    = -1;
      engines[e].forward = 1'b0;
      engines[e].dest    = 0;
      engines[e].pending = 1'b0;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (hf_ready);
    @(posedge clk);
    check(idle, "idle after reset");
    traffic_on = 1'b1;
    if (warmup_cycles > 0) begin
      int snoops;
      snoops    = snoop_pct;
      snoop_pct = 0;
      repeat (warmup_cycles) @(posedge clk);
      while (engine_req_busy || engines.sum() with (int'(item.state != ENG_IDLE)) != 0) begin
        engine_pct = 0;
        @(posedge clk);
      end
      snoop_pct  = snoops;
      engine_pct = 0;
      deaf_all   = 1'b1;
      for (int l = 0; l < num_lines; l++) begin
        deaf[l] = 1'b1;
      end
    end
    if (test_name == "full_retry") begin
      fill_with_retries();
    end
    if (test_name == "recall_queue") begin
      recall_queue();
    end
    if (test_name == "recall_rename") begin
      recall_rename();
    end
    if (test_name inside {"rebind_read", "rebind_write"}) begin
      rebind_after_answer(test_name == "rebind_write");
    end
    if (test_name == "recall_given_up") begin
      recall_given_up();
    end
    traffic_start = cycle;
    repeat (traffic_cycles) @(posedge clk);
    while (!goals_reached() && (cycle - traffic_start < traffic_limit)) @(posedge clk);
    traffic_on = 1'b0;
    drain_start = cycle;

    // Drain, then read every line back from the filter
    begin
      int waited;
      waited = 0;
      while (!drained() && waited < DRAIN_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (!drained()) begin
        fail($sformatf(
             "not drained: snoops out %0d, queued %0d, remote %0d, flights %0d, writes %0d, idle %0d",
             snoops_out,
             snoop_queue.size(),
             remote_reqs.size(),
             flights.size(),
             writes.size(),
             idle
             ));
        for (int e = 0; e < TRK_SNOOP_RSV; e++) begin
          if (u_dut.entry_busy[e]) begin
            $display("  entry %0d state %s recall %0d persist %s line %0d", e,
                     entry_state[e].name(), u_dut.entry_recall[e], entry_phase[e].name(),
                     line_of(u_dut.entry_addr[e]));
          end
        end
        for (int l = 0; l < num_lines; l++) begin
          if (snoop_state[l] != SNP_IDLE) begin
            $display("  line %0d snoop state %0d unique %0d", l, snoop_state[l], snoop_unique[l]);
          end
        end
      end
    end
    // Evictions stop once the drain is done, so the lines hold still
    checking = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!drained() && waited < DRAIN_LIMIT) begin
        @(posedge clk);
        waited++;
      end
    end
    drain_end = cycle;
    repeat (20) @(posedge clk);
    for (int l = 0; l < num_lines; l++) begin
      check_line    = l;
      check_done    = 1'b0;
      check_req     = '{op: TOP_LOOKUP, addr: line_addr[l], id: 8'(l), agent: '0, fields: '0};
      check_pending = 1'b1;
      while (!check_done) @(posedge clk);
    end

    $display("cycles: start %0d, traffic %0d, drain %0d, read-back %0d", traffic_start,
             drain_start - traffic_start, drain_end - drain_start, cycle - drain_end);
    $display("snoops %0d: shared %0d, unique %0d, data %0d, retry %0d", count_snoops, count_shared,
             count_unique, count_data, count_retry);
    $display("broadcasts %0d, resent %0d, cancels %0d, home writes %0d, done %0d", count_bcast,
             count_resend, count_cancel, count_write, count_done);
    $display("evictions %0d, engine takes %0d, tokens without an entry %0d", count_evict,
             count_engine_take, count_stray);
    $display("persistent: %0d activations, %0d deactivations, %0d escalations, %0d marked checks",
             count_pact, count_pdeact, count_escalation, count_marked);
    $display("table: %0d lookups, %0d kicks, %0d yields sent, %0d taken, %0d forwards, %0d others",
             count_lookup, count_kick, count_yield, count_yield_taken, count_forward, count_other);
    $display("recalls: %0d activations, %0d deactivations, %0d events, %0d ways freed",
             count_recall_act, count_recall_deact, count_recall_event, count_freed);
    $display("recalls: one holder %0d, several %0d, dirty %0d, bound %0d, pending %0d, yielded %0d",
             count_recall_one, count_recall_several, count_recall_dirty, count_recall_bound,
             count_recall_pending, count_recall_yield);
    check(recall_line < 0, "recall entry still active after the drain");
    check(count_recall_act == count_recall_deact, "recall activations and deactivations differ");
    check(count_recall_pslot == count_recall_pslot_deact,
          "recall activations and deactivations in persistent slots differ");
    check(count_recall_event == count_recall_deact + count_recall_pslot_deact,
          "recall events and deactivations differ");
    $display("recalls in persistent slots %0d, most recall entries at once %0d",
             count_recall_pslot, most_recalls);
    $display("recalls started during the last one's home write: %0d", count_recall_overlap);
    $display("sink: %0d writebacks sunk, %0d handed to a tracker", count_sink, count_sink_handed);
    $display("victims named %0d, recalls started %0d", count_victim, count_recall_start);
    for (int i = 0; i < PT_SLOTS; i++) begin
      check(slot_line[i] < 0, $sformatf("slot %0d still held after the drain", i));
    end
    check(count_escalation + count_recall_pslot == count_pact,
          "escalation pulses and activations differ");
    check(count_pdeact == count_pact, "activations and deactivations differ");
    if (test_name == "recall") begin
      check(count_recall_one > 0, "no recall of a line at one socket");
      check(count_recall_several > 0, "no recall of a line at several sockets");
      check(count_recall_dirty > 0, "no recall of dirty data");
    end
    if (test_name == "recall_race") begin
      check(count_recall_bound > 0, "no recall found its line bound");
      check(count_recall_yield > 0, "no recall gave its line up to another socket");
      check(count_recall_act > 0, "no recall was made");
    end
    if (test_name == "recall_slow_write") begin
      check(count_recall_dirty > 0, "no recall of dirty data");
      check(count_recall_overlap > 0, "no recall started during the home write of the last one");
    end
    if (test_name == "recall_sink") begin
      check(count_recall_pending > 0, "no recall met a writeback in the sink");
      check(count_sink > 0, "no writeback was sunk");
    end
    if (recall_all) begin
      int distinct;
      distinct = 0;
      for (int l = 0; l < num_lines; l++) begin
        distinct += recalled[l];
      end
      $display("lines recalled %0d of %0d", distinct, num_lines);
      check(distinct >= HF_WAYS, "fewer lines recalled than the set has ways");
    end
    if (test_name == "full_retry") begin
      $display("snoops retried with every entry held: %0d", count_refused);
      check(count_refused > 0, "no snoop was retried with every entry held");
      check(count_recall_act > 0, "no recall was made");
    end
    if (test_name == "escalate") begin
      check(count_pact > 0, "no request escalated");
    end
    if (test_name == "persist") begin
      check(count_pact > 0, "no request escalated");
      check(count_kick > 0, "no kick was sent");
      check(count_yield_taken > 0, "no yield was taken");
      check(count_marked > 0, "no marked check waited");
    end
    if (!(test_name inside {"recall_rename", "recall_given_up"})) begin
      check(count_shared + count_unique + count_data > 0, "no snoop was granted");
    end
    if (!(test_name inside {"recall_rename", "rebind_read", "rebind_write",
                            "recall_given_up"})) begin
      check(count_bcast > 0, "no broadcast was sent");
    end
    if (test_name == "recall_queue") begin
      check(count_recall_pslot >= tsy_trk_home_pkg::HOME_RECALL_PSLOTS, "recalls took too few persistent slots");
      check(most_recalls >= 4, "fewer than four recalls at once");
    end
    if (test_name == "set_full") begin
      $display("full sets met %0d", count_set_full);
      check(count_set_full > 0, "no acquire found its set full");
      check(count_recall_act > 0, "no recall was made");
    end

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
