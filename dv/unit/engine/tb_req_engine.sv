// =============================================================================
// tb_req_engine.sv : request engine with the tag arrays and mesh models
// =============================================================================

module tb_req_engine;

  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_req_engine_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned LINES = 1024;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [SOCKET_W-1:0] SOCKET = 3'd2;
  // Home socket in PA[14:12], line address bits [8:6]
  localparam logic [HOME_LSB_BITS-1:0] HOME_LSB = 6'd12;
  // Array ports of the other owners; the testbench sets up lines on the
  // miss and home ports
  localparam int unsigned TB_TC_ARRIVAL = TC_PORT_ARRIVAL;
  localparam int unsigned TB_TC_PORT = TC_PORT_MISS;
  localparam int unsigned TB_TC_COPIES = TC_PORT_COPIES;
  localparam int unsigned TB_TC_ENGINE = TC_PORT_ENGINE;
  localparam int unsigned TB_TC_FORWARD = TC_PORT_FORWARD;
  localparam int unsigned TB_TC_PORTS = TC_NUM_REQ;
  localparam int unsigned TB_HF_ARRIVAL = HF_PORT_ARRIVAL;
  localparam int unsigned TB_HF_PORT = HF_PORT_HOME;
  localparam int unsigned TB_HF_ENGINE = HF_PORT_ENGINE;
  localparam int unsigned TB_HF_PORTS = HF_NUM_REQ;
  localparam int unsigned TRACKER = 5;
  localparam int unsigned BACKLOG = 512;
  localparam int unsigned ANSWER_WAIT = 100;

  typedef logic [LINE_ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;

  // Model of one line as the testbench set it up
  typedef struct {
    bit                      local_line;
    bit                      present;
    int                      tokens;
    bit                      owner;
    bit                      dirty;
    bit                      write_pending;
    logic [NUM_CLUSTERS-1:0] presence;
    int                      responsible;
    bit                      resp_valid;
    bit                      writing_back;
    bit                      cluster_dirty;
    bit                      mem_dirty;
    line_t                   data;
    int                      sent_tokens;
    int                      sent_owner;
    bit                      sent_dirty;
    int                      answers;
    int                      reads;
    logic [3:0]              last_read;
  } line_model_t;

  typedef struct {
    addr_t addr;
    bit    write;
    bit    persistent;
    int    answers;
    int    redirects;
    int    tokens;
    int    owner;
  } request_t;

  typedef struct {
    int    time_due;
    int    lane;
    addr_t addr;
  } lookup_item_t;

  typedef struct {
    int                 cycle;
    tsy_ptable_action_t action;
  } table_change_t;

  // A stray item answers no open transaction and passes the holds
  typedef struct {
    int              time_due;
    bit              stray;
    tsy_mesh_erdat_t data;
  } read_item_t;

  typedef struct {
    int                 time_due;
    tsy_mesh_snp_done_t done;
  } snoop_item_t;

  typedef struct {
    int                   time_due;
    bit                   stray;
    logic [RQE_IDX_W-1:0] entry;
  } ack_item_t;

  // ===========================================================================
  // Clock, reset and the units
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic               [ TIMEOUT_W-1:0]                req_timeout;

  logic               [RQE_SOURCES-1:0][LANE_SINKS-1:0] req_valid;
  logic               [RQE_SOURCES-1:0][LANE_SINKS-1:0] req_ready;
  tsy_hdr_t           [ NUM_LANES-1:0][LANE_SINKS-1:0] req;

  logic               [TB_TC_PORTS-1:0]                tc_req_valid;
  logic               [TB_TC_PORTS-1:0]                tc_req_ready;
  tsy_tc_req_t        [TB_TC_PORTS-1:0]                tc_req;
  logic               [TB_TC_PORTS-1:0]                tc_rsp_valid;
  logic               [TB_TC_PORTS-1:0]                tc_rsp_ready;
  tsy_tc_rsp_t        [TB_TC_PORTS-1:0]                tc_rsp;
  logic                                               tc_ready;
  tsy_tag_err_t                                       tc_err;

  logic               [TB_HF_PORTS-1:0]                hf_req_valid;
  logic               [TB_HF_PORTS-1:0]                hf_req_ready;
  tsy_hf_req_t        [TB_HF_PORTS-1:0]                hf_req;
  logic               [TB_HF_PORTS-1:0]                hf_rsp_valid;
  logic               [TB_HF_PORTS-1:0]                hf_rsp_ready;
  tsy_hf_rsp_t        [TB_HF_PORTS-1:0]                hf_rsp;
  logic                                               hf_ready;

  logic               [  TC_BANKS-1:0]                tc_ik_req_valid;
  logic               [  TC_BANKS-1:0]                tc_ik_req_ready;
  tsy_tc_req_t        [  TC_BANKS-1:0]                tc_ik_req;
  logic               [  TC_BANKS-1:0]                tc_ik_rsp_valid;
  logic               [  TC_BANKS-1:0]                tc_ik_rsp_ready;
  tsy_tc_rsp_t        [  TC_BANKS-1:0]                tc_ik_rsp;
  logic               [  HF_BANKS-1:0]                hf_ik_req_valid;
  logic               [  HF_BANKS-1:0]                hf_ik_req_ready;
  tsy_hf_req_t        [  HF_BANKS-1:0]                hf_ik_req;
  logic               [  HF_BANKS-1:0]                hf_ik_rsp_valid;
  logic               [  HF_BANKS-1:0]                hf_ik_rsp_ready;
  tsy_hf_rsp_t        [  HF_BANKS-1:0]                hf_ik_rsp;
  tsy_tag_err_t                                       hf_err;
  tsy_tag_freed_t     [  HF_BANKS-1:0]                hf_freed;

  logic                                               mesh_req_valid;
  logic                                               mesh_req_ready;
  tsy_mesh_ereq_t                                     mesh_req;
  logic                                               read_data_valid;
  logic                                               read_data_ready;
  tsy_mesh_erdat_t                                    read_data;
  logic                                               write_ack_valid;
  logic                                               write_ack_ready;
  logic               [ RQE_IDX_W-1:0]                write_ack;
  logic                                               ack_valid;
  logic                                               ack_ready;
  logic               [ RQE_IDX_W-1:0]                ack;
  logic                                               write_data_valid;
  logic                                               write_data_ready;
  tsy_mesh_ewdat_t                                    write_data;
  logic                                               snoop_valid;
  logic                                               snoop_ready;
  tsy_mesh_snp_req_t                                  snoop;
  logic                                               snoop_done_valid;
  logic                                               snoop_done_ready;
  tsy_mesh_snp_done_t                                 snoop_done;
  logic                                               inject_valid;
  logic                                               inject_ready;
  tsy_pkt_t                                           inject;
  logic                                               cancel_valid;
  logic                                               cancel_ready;
  tsy_rqe_cancel_t                                    cancel;
  logic               [           1:0]                tracker_done_valid;
  logic               [           1:0][TRK_IDX_W-1:0] tracker_done_entry;
  logic                                               done_valid;
  logic               [ RQE_IDX_W-1:0]                done_entry;
  logic                                               action_valid;
  logic                                               action_ready;
  tsy_ptable_action_t                                 action;
  logic               [RQE_SOURCES-1:0]                lookup_valid;
  logic               [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] lookup_addr;
  logic               [RQE_SOURCES-1:0]                lookup_result_valid;
  logic               [RQE_SOURCES-1:0]                lookup_active;
  logic               [RQE_SOURCES-1:0][   SOCKET_W-1:0] lookup_socket;
  logic               [RQE_SOURCES-1:0][    PSLOT_W-1:0] lookup_slot;
  logic               [RQE_SOURCES-1:0]                lookup_write;
  logic                                               yield_valid;
  logic                                               yield_ready;
  tsy_trk_yield_t                                     yield;
  logic                                               idle;

  // Ports of the other owners: the testbench sets up lines on the miss and
  // home ports, and the rest stay quiet
  logic                                               tb_tc_valid;
  tsy_tc_req_t                                        tb_tc_req;
  logic                                               tb_hf_valid;
  tsy_hf_req_t                                        tb_hf_req;

  // The former intake ports stay unused
  for (genvar p = 0; p < NUM_LANES; p++) begin : g_unused_intake
    assign tc_req_valid[TC_PORT_INTAKE0+p] = 1'b0;
    assign tc_req[TC_PORT_INTAKE0+p]       = '0;
    assign tc_rsp_ready[TC_PORT_INTAKE0+p] = 1'b1;
  end
  assign hf_req_valid[HF_PORT_INTAKE] = 1'b0;
  assign hf_req[HF_PORT_INTAKE]       = '0;
  assign hf_rsp_ready[HF_PORT_INTAKE] = 1'b1;

  assign tc_req_valid[TB_TC_ARRIVAL] = 1'b0;
  assign tc_req[TB_TC_ARRIVAL]       = '0;
  assign tc_req_valid[TB_TC_COPIES]  = 1'b0;
  assign tc_req[TB_TC_COPIES]        = '0;
  assign tc_req_valid[TB_TC_PORT]      = tb_tc_valid;
  assign tc_req[TB_TC_PORT]            = tb_tc_req;
  assign tc_rsp_ready[TB_TC_ARRIVAL] = 1'b1;
  assign tc_rsp_ready[TB_TC_COPIES]  = 1'b1;
  assign tc_rsp_ready[TB_TC_PORT]      = 1'b1;
  assign hf_req_valid[TB_HF_ARRIVAL] = 1'b0;
  assign hf_req[TB_HF_ARRIVAL]       = '0;
  assign hf_req_valid[TB_HF_PORT]      = tb_hf_valid;
  assign hf_req[TB_HF_PORT]            = tb_hf_req;
  assign hf_rsp_ready[TB_HF_ARRIVAL] = 1'b1;
  assign hf_rsp_ready[TB_HF_PORT]      = 1'b1;

  // Answers to the engine's home filter port can be held back, as a full
  // response queue would, to open the window between an answer and its use.
  // The holds change at a falling edge, as the other inputs do.
  logic                                               hold_engine_answers;
  logic                                               engine_hf_rsp_valid;
  logic                                               engine_hf_rsp_ready;

  assign engine_hf_rsp_valid          = hf_rsp_valid[TB_HF_ENGINE] && !hold_engine_answers;
  assign hf_rsp_ready[TB_HF_ENGINE]   = engine_hf_rsp_ready && !hold_engine_answers;

  // Lookups of the intake in the token cache can be held in their bank
  // queues, after the requests' table lookups have been answered
  logic                                               hold_intake;
  logic               [  TC_BANKS-1:0]                engine_tc_ik_valid;
  logic               [  TC_BANKS-1:0]                engine_tc_ik_ready;

  assign tc_ik_req_valid              = engine_tc_ik_valid & ~{TC_BANKS{hold_intake}};
  assign engine_tc_ik_ready           = tc_ik_req_ready & ~{TC_BANKS{hold_intake}};

  tsy_req_engine #(
      .TC_LINES_INST(LINES),
      .HF_LINES_INST(LINES)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .socket_id_i(SOCKET),
      .home_lsb_i(HOME_LSB),
      .req_timeout_i(req_timeout),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i(req),
      .tc_ik_req_valid_o(engine_tc_ik_valid),
      .tc_ik_req_ready_i(engine_tc_ik_ready),
      .tc_ik_req_o(tc_ik_req),
      .tc_ik_rsp_valid_i(tc_ik_rsp_valid),
      .tc_ik_rsp_ready_o(tc_ik_rsp_ready),
      .tc_ik_rsp_i(tc_ik_rsp),
      .hf_ik_req_valid_o(hf_ik_req_valid),
      .hf_ik_req_ready_i(hf_ik_req_ready),
      .hf_ik_req_o(hf_ik_req),
      .hf_ik_rsp_valid_i(hf_ik_rsp_valid),
      .hf_ik_rsp_ready_o(hf_ik_rsp_ready),
      .hf_ik_rsp_i(hf_ik_rsp),
      .tc_req_valid_o({tc_req_valid[TB_TC_FORWARD], tc_req_valid[TB_TC_ENGINE]}),
      .tc_req_ready_i({tc_req_ready[TB_TC_FORWARD], tc_req_ready[TB_TC_ENGINE]}),
      .tc_req_o({tc_req[TB_TC_FORWARD], tc_req[TB_TC_ENGINE]}),
      .tc_rsp_valid_i({tc_rsp_valid[TB_TC_FORWARD], tc_rsp_valid[TB_TC_ENGINE]}),
      .tc_rsp_ready_o({tc_rsp_ready[TB_TC_FORWARD], tc_rsp_ready[TB_TC_ENGINE]}),
      .tc_rsp_i({tc_rsp[TB_TC_FORWARD], tc_rsp[TB_TC_ENGINE]}),
      .hf_req_valid_o(hf_req_valid[TB_HF_ENGINE]),
      .hf_req_ready_i(hf_req_ready[TB_HF_ENGINE]),
      .hf_req_o(hf_req[TB_HF_ENGINE]),
      .hf_rsp_valid_i(engine_hf_rsp_valid),
      .hf_rsp_ready_o(engine_hf_rsp_ready),
      .hf_rsp_i(hf_rsp[TB_HF_ENGINE]),
      .hf_freed_i(hf_freed),
      .mesh_req_valid_o(mesh_req_valid),
      .mesh_req_ready_i(mesh_req_ready),
      .mesh_req_o(mesh_req),
      .read_data_valid_i(read_data_valid),
      .read_data_ready_o(read_data_ready),
      .read_data_i(read_data),
      .write_ack_valid_i(write_ack_valid),
      .write_ack_ready_o(write_ack_ready),
      .write_ack_i(write_ack),
      .ack_valid_o(ack_valid),
      .ack_ready_i(ack_ready),
      .ack_o(ack),
      .write_data_valid_o(write_data_valid),
      .write_data_ready_i(write_data_ready),
      .write_data_o(write_data),
      .snoop_valid_o(snoop_valid),
      .snoop_ready_i(snoop_ready),
      .snoop_o(snoop),
      .snoop_done_valid_i(snoop_done_valid),
      .snoop_done_ready_o(snoop_done_ready),
      .snoop_done_i(snoop_done),
      .inject_rsp_valid_o(inject_valid),
      .inject_rsp_ready_i(inject_ready),
      .inject_rsp_o(inject),
      .cancel_valid_i(cancel_valid),
      .cancel_ready_o(cancel_ready),
      .cancel_i(cancel),
      .tracker_done_valid_i(tracker_done_valid),
      .tracker_done_entry_i(tracker_done_entry),
      .done_valid_o(done_valid),
      .done_entry_o(done_entry),
      .action_valid_i(action_valid),
      .action_ready_o(action_ready),
      .action_i(action),
      .kick_valid_i(1'b0),
      .kick_ready_o(),
      .kick_i('0),
      .lookup_valid_o(lookup_valid),
      .lookup_addr_o(lookup_addr),
      .lookup_result_valid_i(lookup_result_valid),
      .lookup_active_i(lookup_active),
      .lookup_socket_i(lookup_socket),
      .lookup_slot_i(lookup_slot),
      .lookup_write_i(lookup_write),
      .yield_valid_o(yield_valid),
      .yield_ready_i(yield_ready),
      .yield_o(yield),
      .idle_o(idle)
  );

  tsy_tcache #(
      .LINES(LINES)
  ) u_tcache (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (tc_ready),
      .way_limit_i(TC_WAY_LIMIT_W'(TC_WAYS)),
      .req_valid_i(tc_req_valid),
      .req_ready_o(tc_req_ready),
      .req_i      (tc_req),
      .rsp_valid_o(tc_rsp_valid),
      .rsp_ready_i(tc_rsp_ready),
      .rsp_o      (tc_rsp),
      .tc_ik_req_valid_i(tc_ik_req_valid),
      .tc_ik_req_ready_o(tc_ik_req_ready),
      .tc_ik_req_i(tc_ik_req),
      .tc_ik_rsp_valid_o(tc_ik_rsp_valid),
      .tc_ik_rsp_ready_i(tc_ik_rsp_ready),
      .tc_ik_rsp_o(tc_ik_rsp),
      .err_o      (tc_err)
  );

  tsy_hfilter #(
      .LINES(LINES)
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
      .hf_ik_req_valid_i(hf_ik_req_valid),
      .hf_ik_req_ready_o(hf_ik_req_ready),
      .hf_ik_req_i(hf_ik_req),
      .hf_ik_rsp_valid_o(hf_ik_rsp_valid),
      .hf_ik_rsp_ready_i(hf_ik_rsp_ready),
      .hf_ik_rsp_o(hf_ik_rsp),
      .err_o      (hf_err)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================

  int                              cycle;
  int                              errors;
  int                              checks;
  int                              seed;
  string                           test_name;

  line_model_t                     lines            [     addr_t];
  request_t                        requests         [int];
  int                              answered_packets;
  int                              accepted;
  int                              hf_acquires;
  int                              hf_writes;
  int                              hf_releases;
  int                              release_cycle    [RQE_ENTRIES];
  int                              released_entries;
  int                              longest_hold;
  int                              done_pulses;

  // Stream queues driven by the cycle process
  tsy_hdr_t                        source_q         [RQE_SOURCES] [$];
  tsy_tc_req_t                     tb_tc_q          [          $];
  tsy_tc_rsp_t                     tb_tc_rsp_q      [          $];
  tsy_hf_req_t                     tb_hf_q          [          $];
  tsy_hf_rsp_t                     tb_hf_rsp_q      [          $];
  read_item_t                      read_q           [          $];
  snoop_item_t                     snoop_q          [          $];
  ack_item_t                       write_ack_q      [          $];
  tsy_rqe_cancel_t                 cancel_q         [          $];
  logic            [TRK_IDX_W-1:0] tracker_done_q   [          $];
  logic            [TRK_IDX_W-1:0] home_done_q      [          $];
  tsy_ptable_action_t              action_q         [          $];
  lookup_item_t                    lookup_q         [          $];
  tsy_trk_yield_t                  yields           [          $];

  // Persistent table model: the active entry of each line that has one
  tsy_ptable_action_t              persist          [     addr_t];

  // Actions that the engine took, by line, and the hand-over of the packet
  // that the data stage offers
  table_change_t                   table_log        [     addr_t] [$];
  int                              handover_cycle;
  bit                              inject_held;
  int                              yield_percent;
  bit                              only_responsible;

  // Home model
  addr_t                           read_addr        [RQE_ENTRIES];
  bit                              read_open        [RQE_ENTRIES];
  bit                              read_answered    [RQE_ENTRIES];
  bit                              write_open       [RQE_ENTRIES];
  addr_t                           write_addr       [RQE_ENTRIES];
  int                              writes_seen;
  int                              accept_cycle;
  int                              read_cycle;
  int                              write_lines      [     addr_t];
  bit                              hold_reads;
  bit                              hold_inject;
  bit                              hold_write_data;
  bit                              hold_write_acks;
  int                              home_acks;
  int                              strays_taken;
  int                              ready_percent;
  int                              delay_max;

  // Freed ways of the home filter, one event a bank a cycle, and the set
  // waits and acquires that the set tests watch
  tsy_tag_freed_t                  freed_q          [HF_BANKS][$];
  addr_t                           watch_addr;
  int                              watch_acquires;
  int                              most_set_waits;

  function automatic void fail(string message); /*verilator no_inline_task*/
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message); /*verilator no_inline_task*/
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic bit chance(int percent); /*verilator no_inline_task*/
    return ($urandom_range(99) < percent);
  endfunction

  // Bank and set of a home filter line, as the array places it
  localparam int unsigned TB_HF_BANK_W = tag_bank_w(HF_BANKS);
  localparam int unsigned TB_HF_SET_W = tag_set_w(LINES, HF_WAYS, HF_BANKS);

  function automatic int hf_bank(addr_t addr); /*verilator no_inline_task*/
    return int'(tag_bank(addr, TB_HF_BANK_W, TB_HF_SET_W));
  endfunction

  function automatic tsy_tag_freed_t freed_event(addr_t addr); /*verilator no_inline_task*/
    tsy_tag_freed_t item;
    item.valid = 1'b1;
    item.bank  = TAG_BANK_W'(hf_bank(addr));
    item.set   = TAG_SET_W'(addr[TB_HF_BANK_W+:TB_HF_SET_W]);
    return item;
  endfunction

  function automatic int set_waits(); /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if (u_dut.state[e] == RQE_SET_WAIT) count++;
    end
    return count;
  endfunction

  function automatic line_t line_pattern(addr_t addr); /*verilator no_inline_task*/
    line_t value;
    for (int w = 0; w < LINE_W / 32; w++) begin
      value[w*32+:32] = 32'(addr) * 32'h9E37_79B9 + 32'(w);
    end
    return value;
  endfunction

  // ===========================================================================
  // One cycle process: drive at the falling edge, sample transfers after it
  // ===========================================================================

  task automatic drive_inputs(); /*verilator no_inline_task*/
    for (int s = 0; s < RQE_SOURCES; s++) begin
      req_valid[s/LANE_SINKS][s%LANE_SINKS] = (source_q[s].size() > 0);
      req[s/LANE_SINKS][s%LANE_SINKS]       = (source_q[s].size() > 0) ? source_q[s][0] : '0;
    end

    tb_tc_valid        = (tb_tc_q.size() > 0);
    tb_tc_req          = (tb_tc_q.size() > 0) ? tb_tc_q[0] : '0;
    tb_hf_valid        = (tb_hf_q.size() > 0);
    tb_hf_req          = (tb_hf_q.size() > 0) ? tb_hf_q[0] : '0;

    mesh_req_ready     = chance(ready_percent);
    ack_ready          = chance(ready_percent);
    write_data_ready   = chance(ready_percent) && !hold_write_data;
    snoop_ready        = chance(ready_percent);
    inject_ready       = chance(ready_percent) && !hold_inject;

    read_data_valid    = (read_q.size() > 0) && (read_q[0].time_due <= cycle)
                         && (!hold_reads || read_q[0].stray);
    read_data          = (read_q.size() > 0) ? read_q[0].data : '0;
    snoop_done_valid   = (snoop_q.size() > 0) && (snoop_q[0].time_due <= cycle);
    snoop_done         = (snoop_q.size() > 0) ? snoop_q[0].done : '0;
    write_ack_valid    = (write_ack_q.size() > 0) && (write_ack_q[0].time_due <= cycle)
                         && (!hold_write_acks || write_ack_q[0].stray);
    write_ack          = (write_ack_q.size() > 0) ? write_ack_q[0].entry : '0;
    cancel_valid       = (cancel_q.size() > 0);
    cancel             = (cancel_q.size() > 0) ? cancel_q[0] : '0;

    tracker_done_valid = '0;
    tracker_done_entry = '0;
    if (tracker_done_q.size() > 0) begin
      tracker_done_valid[0] = 1'b1;
      tracker_done_entry[0] = tracker_done_q.pop_front();
    end
    if (home_done_q.size() > 0) begin
      tracker_done_valid[1] = 1'b1;
      tracker_done_entry[1] = home_done_q.pop_front();
    end

    for (int b = 0; b < HF_BANKS; b++) begin
      hf_freed[b] = (freed_q[b].size() > 0) ? freed_q[b].pop_front() : '0;
    end

    action_valid = (action_q.size() > 0);
    action       = (action_q.size() > 0) ? action_q[0] : '0;
    yield_ready  = chance(yield_percent);

    // Lookups answer exactly three cycles after they were made
    lookup_result_valid = '0;
    lookup_active       = '0;
    lookup_socket       = '0;
    lookup_slot         = '0;
    lookup_write        = '0;
    while ((lookup_q.size() > 0) && (lookup_q[0].time_due == cycle)) begin
      lookup_item_t item;
      item = lookup_q.pop_front();
      lookup_result_valid[item.lane] = 1'b1;
      if (persist.exists(item.addr)) begin
        lookup_active[item.lane] = persist[item.addr].active;
        lookup_socket[item.lane] = persist[item.addr].socket;
        lookup_slot[item.lane]   = persist[item.addr].slot;
        lookup_write[item.lane]  = persist[item.addr].write;
      end
    end
    check(lookup_q.size() == 0 || lookup_q[0].time_due > cycle, "lookup answer missed");
  endtask

  int last_due;

  function automatic int due_time(); /*verilator no_inline_task*/
    int due;
    due = cycle + 1 + $urandom_range(delay_max);
    if (due < last_due) due = last_due;
    last_due = due;
    return due;
  endfunction

  task automatic sample_transfers(); /*verilator no_inline_task*/
    // Requests
    for (int s = 0; s < RQE_SOURCES; s++) begin
      if (req_valid[s/LANE_SINKS][s%LANE_SINKS] && req_ready[s/LANE_SINKS][s%LANE_SINKS]) begin
        void'(source_q[s].pop_front());
        accepted++;
        accept_cycle = cycle;
      end
    end

    // Testbench ports of the tag arrays
    if (tc_req_valid[TB_TC_PORT] && tc_req_ready[TB_TC_PORT]) void'(tb_tc_q.pop_front());
    if (tc_rsp_valid[TB_TC_PORT]) tb_tc_rsp_q.push_back(tc_rsp[TB_TC_PORT]);
    if (hf_req_valid[TB_HF_PORT] && hf_req_ready[TB_HF_PORT]) void'(tb_hf_q.pop_front());
    if (hf_rsp_valid[TB_HF_PORT]) tb_hf_rsp_q.push_back(hf_rsp[TB_HF_PORT]);

    // Local home: reads and writes
    if (mesh_req_valid && mesh_req_ready) begin
      home_request(mesh_req);
    end
    if (read_data_valid && read_data_ready) begin
      if (read_q[0].stray) begin
        strays_taken++;
      end else begin
        read_answered[read_data.entry] = 1'b1;
      end
      void'(read_q.pop_front());
    end
    if (ack_valid && ack_ready) begin
      home_acks++;
      check(read_open[ack] && read_answered[ack], $sformatf("ack of entry %0d without a read", ack
            ));
      read_open[ack] = 1'b0;
    end
    if (write_data_valid && write_data_ready) begin
      home_write_data(write_data);
    end
    if (write_ack_valid && write_ack_ready) begin
      if (write_ack_q[0].stray) strays_taken++;
      void'(write_ack_q.pop_front());
    end

    // Clusters
    if (snoop_valid && snoop_ready) begin
      cluster_snoop(snoop);
    end
    if (snoop_done_valid && snoop_done_ready) void'(snoop_q.pop_front());

    // Responses and pulses
    if (inject_valid && !inject_held) begin
      handover_cycle = cycle;
      inject_held    = 1'b1;
    end
    if (inject_valid && inject_ready) begin
      check_tokens(inject);
      inject_held = 1'b0;
    end
    if (cancel_valid && cancel_ready) void'(cancel_q.pop_front());
    if (action_valid && action_ready) begin
      table_log[action.addr].push_back('{cycle: cycle, action: action});
      void'(action_q.pop_front());
    end
    if (yield_valid && yield_ready) yields.push_back(yield);
    for (int s = 0; s < RQE_SOURCES; s++) begin
      if (lookup_valid[s]) begin
        lookup_q.push_back('{time_due: cycle + 3, lane: s, addr: lookup_addr[s]});
      end
    end
    if (done_valid) done_pulses++;

    // Every way that the home filter frees, from its answers
    for (int p = 0; p < TB_HF_PORTS; p++) begin
      if (hf_rsp_valid[p] && hf_rsp_ready[p] && (hf_rsp[p].status == TRS_FREED)) begin
        freed_q[hf_bank(hf_rsp[p].addr)].push_back(freed_event(hf_rsp[p].addr));
      end
    end

    // Forwarding acquires of the watched line and entries waiting on sets
    if (hf_req_valid[TB_HF_ENGINE] && hf_req_ready[TB_HF_ENGINE]
        && (hf_req[TB_HF_ENGINE].op == TOP_ACQUIRE) && (hf_req[TB_HF_ENGINE].addr == watch_addr)) begin
      watch_acquires++;
    end
    if (set_waits() > most_set_waits) most_set_waits = set_waits();

    // Home filter operations of the engine
    for (int b = 0; b < HF_BANKS; b++) begin
      if (hf_ik_req_valid[b] && hf_ik_req_ready[b]) hf_acquires++;
    end
    if (hf_req_valid[TB_HF_ENGINE] && hf_req_ready[TB_HF_ENGINE]) begin
      unique case (hf_req[TB_HF_ENGINE].op)
        TOP_ACQUIRE: hf_acquires++;
        TOP_WRITE:   hf_writes++;
        TOP_RELEASE: hf_releases++;
        default:     fail("lookup on the engine's home filter port");
      endcase
    end

    // Cycles from a transient entry's release of a local line to its done
    // pulse, which frees it
    if (hf_req_valid[TB_HF_ENGINE] && hf_req_ready[TB_HF_ENGINE]
        && (hf_req[TB_HF_ENGINE].op == TOP_RELEASE)
        && !u_dut.entry[hf_req[TB_HF_ENGINE].agent.index[RQE_IDX_W-1:0]].forward) begin
      release_cycle[hf_req[TB_HF_ENGINE].agent.index[RQE_IDX_W-1:0]] = cycle;
    end
    if (done_valid && (release_cycle[done_entry] >= 0)) begin
      if (cycle - release_cycle[done_entry] > longest_hold) begin
        longest_hold = cycle - release_cycle[done_entry];
      end
      release_cycle[done_entry] = -1;
      released_entries++;
    end
    check(!(tc_err.valid || hf_err.valid), "tag array error");
  endtask

  initial begin
    req_valid          = '0;
    req                = '0;
    mesh_req_ready     = 1'b0;
    ack_ready          = 1'b0;
    write_data_ready   = 1'b0;
    snoop_ready        = 1'b0;
    inject_ready       = 1'b0;
    read_data_valid    = 1'b0;
    read_data          = '0;
    snoop_done_valid   = 1'b0;
    snoop_done         = '0;
    write_ack_valid    = 1'b0;
    write_ack          = '0;
    cancel             = '0;
    tracker_done_entry = '0;
    tb_tc_valid        = 1'b0;
    tb_tc_req          = '0;
    tb_hf_valid        = 1'b0;
    tb_hf_req          = '0;
    hf_freed           = '0;
    cancel_valid       = 1'b0;
    tracker_done_valid = '0;
    action_valid       = 1'b0;
    action             = '0;
    yield_ready        = 1'b0;
    lookup_result_valid = '0;
    lookup_active      = '0;
    lookup_socket      = '0;
    lookup_slot        = '0;
    lookup_write       = '0;
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n) begin
        drive_inputs();
        #1;
        sample_transfers();
      end
    end
  end

  // ===========================================================================
  // Local home model
  // ===========================================================================

  task automatic home_request(tsy_mesh_ereq_t request); /*verilator no_inline_task*/
    read_item_t item;
    int         entry;
    entry = int'(request.entry);
    check(lines.exists(request.addr) && lines[request.addr].local_line, $sformatf(
          "home request for a line that is not local: %h", request.addr));
    if (request.opcode == MREQ_WRITE_LINE) begin
      check(!write_open[entry], "second write of one entry");
      write_open[entry] = 1'b1;
      write_addr[entry] = request.addr;
      return;
    end
    check(!read_open[entry], $sformatf("second read of entry %0d", entry));
    read_open[entry]     = 1'b1;
    read_cycle           = cycle;
    read_answered[entry] = 1'b0;
    read_addr[entry]     = request.addr;
    lines[request.addr].reads++;
    lines[request.addr].last_read = request.opcode;
    item.time_due                 = due_time();
    item.stray                    = 1'b0;
    item.data                     = '0;
    item.data.entry               = request.entry;
    item.data.state               = (request.opcode == MREQ_READ_UNIQUE) ? MST_UC : MST_SC;
    item.data.dirty               = lines[request.addr].mem_dirty;
    item.data.data                = lines[request.addr].data;
    read_q.push_back(item);
  endtask

  task automatic home_write_data(tsy_mesh_ewdat_t data); /*verilator no_inline_task*/
    ack_item_t item;
    int        entry;
    entry = int'(data.entry);
    check(write_open[entry], $sformatf("write data of entry %0d without a request", entry));
    check(data.data == lines[write_addr[entry]].data, "written line differs");
    write_open[entry] = 1'b0;
    writes_seen++;
    write_lines[write_addr[entry]] = 1;
    lines[write_addr[entry]].mem_dirty = 1'b0;
    item.time_due = due_time();
    item.stray    = 1'b0;
    item.entry    = data.entry;
    write_ack_q.push_back(item);
  endtask

  // ===========================================================================
  // Cluster model of remote lines
  // ===========================================================================

  task automatic cluster_snoop(tsy_mesh_snp_req_t request); /*verilator no_inline_task*/
    snoop_item_t item;
    addr_t       addr;
    addr = request.addr;
    check(lines.exists(addr) && !lines[addr].local_line, $sformatf(
          "snoop of a line that is not remote: %h", addr));
    check((request.presence & ~lines[addr].presence) == '0, "snoop of a cluster without a copy");
    item.time_due  = due_time();
    item.done      = '0;
    item.done.id   = request.id;
    item.done.addr = addr;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      item.done.states[c] = MST_I;
      if (request.presence[c]) begin
        if (lines[addr].resp_valid && (lines[addr].responsible == c)) begin
          if (!lines[addr].writing_back) begin
            item.done.has_data = 1'b1;
            item.done.dirty    = lines[addr].cluster_dirty;
            item.done.data     = lines[addr].data;
            // The copy left in MST_SO is clean from now on, and the token
            // cache keeps the flag with the owner token
            if (request.opcode == MSNP_SHARED) begin
              item.done.states[c]       = MST_SO;
              lines[addr].dirty         = lines[addr].dirty || lines[addr].cluster_dirty;
              lines[addr].cluster_dirty = 1'b0;
            end
          end
        end else if (request.opcode == MSNP_SHARED) begin
          item.done.states[c] = MST_SC;
        end
        // A responsible copy that is being written back with the owner token
        // held stays on record until its write-back reaches the bridge
        if ((item.done.states[c] == MST_I)
            && !(lines[addr].writing_back && lines[addr].resp_valid && lines[addr].owner
                 && (lines[addr].responsible == c))) begin
          lines[addr].presence[c] = 1'b0;
          if (lines[addr].responsible == c) begin
            lines[addr].resp_valid = 1'b0;
          end
        end
      end
    end
    snoop_q.push_back(item);
  endtask

  // ===========================================================================
  // Responses
  // ===========================================================================

  function automatic int request_key(logic [SOCKET_W-1:0] src, logic [TAG_W-1:0] tag); /*verilator no_inline_task*/
    return (int'(src) << TAG_W) | int'(tag);
  endfunction

  // The entries see an action a few cycles after the port takes it, so a
  // packet handed over within TABLE_LAG cycles of a change may follow either
  // the old or the new state of the table.
  localparam int TABLE_LAG = 8;
  localparam int OWN_REQUESTER = -1;

  function automatic int destination_of(tsy_ptable_action_t action); /*verilator no_inline_task*/
    if (action.active && (action.socket != SOCKET)) begin
      return forward_key(action.socket, int'(action.slot));
    end
    return OWN_REQUESTER;
  endfunction

  // Destinations that the table allowed at a hand-over
  function automatic bit destination_allowed(addr_t addr, int destination, int handover); /*verilator no_inline_task*/
    tsy_ptable_action_t state;
    table_change_t      change;
    bit                 allowed;
    state = '0;
    if (!table_log.exists(addr)) return destination == OWN_REQUESTER;
    foreach (table_log[addr][i]) begin
      if (table_log[addr][i].cycle <= handover - TABLE_LAG) state = table_log[addr][i].action;
    end
    allowed = (destination_of(state) == destination);
    foreach (table_log[addr][i]) begin
      change = table_log[addr][i];
      if ((change.cycle > handover - TABLE_LAG) && (change.cycle <= handover)
          && (destination_of(change.action) == destination)) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  // Open transient request of the line whose decided answer the packet can be
  function automatic int redirect_source(tsy_pkt_t pkt); /*verilator no_inline_task*/
    foreach (requests[key]) begin
      if (!requests[key].persistent && (requests[key].addr == pkt.hdr.addr)
          && (requests[key].answers == 0)
          && (requests[key].write ? (pkt.hdr.has_data == pkt.hdr.owner)
              : ((pkt.hdr.tokens == 1) && pkt.hdr.has_data))) begin
        return key;
      end
    end
    return -1;
  endfunction

  task automatic check_tokens(tsy_pkt_t pkt); /*verilator no_inline_task*/
    int    key;
    int    source;
    int    forward_answers;
    addr_t addr;
    bit    expect_dirty;
    key = request_key(pkt.hdr.dst, pkt.hdr.tag);
    answered_packets++;
    check(
        pkt.hdr.cls == CLS_RSP && pkt.hdr.opcode == OP_TOKENS && pkt.hdr.src == SOCKET
          && !pkt.hdr.bcast,
        "response header");
    if (!requests.exists(key)) begin
      fail($sformatf("response to no request: src %0d tag %0d", pkt.hdr.dst, pkt.hdr.tag));
      return;
    end
    addr = requests[key].addr;
    check(pkt.hdr.addr == addr, "response line");
    check(pkt.hdr.tokens != 0 && pkt.hdr.tokens <= NUM_TOKENS, "token count");
    check(!pkt.hdr.owner || pkt.hdr.has_data, "owner token without data");
    check(!pkt.hdr.dirty || pkt.hdr.owner, "dirty without the owner token");

    // A transient answer handed over under another socket's active request
    // goes to that request instead, with the tokens and data decided on
    source = -1;
    if (requests[key].persistent
        && ((requests[key].answers > requests[key].redirects)
            || (pkt.hdr.has_data != pkt.hdr.owner))) begin
      source = redirect_source(pkt);
    end
    if (source >= 0) begin
      check(destination_allowed(addr, key, handover_cycle), $sformatf(
            "transient answer to src %0d tag %0d, which was not active at the hand-over",
            pkt.hdr.dst, pkt.hdr.tag));
      requests[source].answers++;
      requests[source].redirects++;
      requests[key].redirects++;
    end else if (!requests[key].persistent) begin
      check(destination_allowed(addr, OWN_REQUESTER, handover_cycle), $sformatf(
            "answer to src %0d tag %0d while another socket's request is active",
            pkt.hdr.dst, pkt.hdr.tag));
    end

    requests[key].answers++;
    requests[key].tokens += int'(pkt.hdr.tokens);
    requests[key].owner += int'(pkt.hdr.owner);
    forward_answers = requests[key].answers;
    if (requests[key].persistent) forward_answers -= requests[key].redirects;
    check((source >= 0) || (forward_answers == 1), $sformatf(
          "second answer to src %0d tag %0d", pkt.hdr.dst, pkt.hdr.tag));
    if (!requests[key].write && !requests[key].persistent) begin
      check(pkt.hdr.tokens == 1 && pkt.hdr.has_data, "a read takes one token with the data");
    end
    if (requests[key].persistent && (source < 0)) begin
      check(pkt.hdr.has_data == pkt.hdr.owner, "forwarded data goes with the owner token");
    end
    if (pkt.hdr.has_data) begin
      check(pkt.data == lines[addr].data, $sformatf("data of line %h", addr));
    end
    if (pkt.hdr.owner) begin
      expect_dirty = lines[addr].local_line ? lines[addr].mem_dirty
                   : (lines[addr].dirty || lines[addr].cluster_dirty);
      check(pkt.hdr.dirty == expect_dirty, $sformatf("dirty flag of line %h", addr));
      lines[addr].sent_dirty = pkt.hdr.dirty;
    end
    lines[addr].sent_tokens += int'(pkt.hdr.tokens);
    lines[addr].sent_owner += int'(pkt.hdr.owner);
    lines[addr].answers++;
  endtask

  // ===========================================================================
  // Tag-array access of the testbench
  // ===========================================================================

  task automatic tc_op(tsy_tag_op_e op, addr_t addr, tsy_agent_t agent, tsy_tc_fields_t fields,
                       output tsy_tc_rsp_t rsp); /*verilator no_inline_task*/
    tsy_tc_req_t request;
    request        = '0;
    request.op     = op;
    request.addr   = addr;
    request.agent  = agent;
    request.fields = fields;
    tb_tc_q.push_back(request);
    while (tb_tc_rsp_q.size() == 0) @(posedge clk);
    rsp = tb_tc_rsp_q.pop_front();
  endtask

  task automatic hf_op(tsy_tag_op_e op, addr_t addr, tsy_agent_t agent, tsy_hf_fields_t fields,
                       output tsy_hf_rsp_t rsp); /*verilator no_inline_task*/
    tsy_hf_req_t request;
    request        = '0;
    request.op     = op;
    request.addr   = addr;
    request.agent  = agent;
    request.fields = fields;
    tb_hf_q.push_back(request);
    while (tb_hf_rsp_q.size() == 0) @(posedge clk);
    rsp = tb_hf_rsp_q.pop_front();
  endtask

  function automatic tsy_agent_t tracker_agent(int index); /*verilator no_inline_task*/
    tsy_agent_t agent;
    agent.kind  = AGK_TRACKER;
    agent.index = AGENT_IDX_W'(index);
    return agent;
  endfunction

  // Line homed here when bits [8:6] name this socket
  function automatic addr_t make_addr(bit local_line, int index); /*verilator no_inline_task*/
    addr_t addr;
    logic [2:0] home;
    addr       = '0;
    addr[5:0]  = 6'(index);
    addr[20:9] = 12'(index >> 6) + 12'h35;
    home       = local_line ? SOCKET : 3'(SOCKET + 1 + (index % 7));
    addr[8:6]  = home;
    return addr;
  endfunction

  // Random line state, written into its array
  task automatic setup_line(addr_t addr, bit local_line, int tokens, bit owner, bit write_pending,
                            bit resp_valid, bit writing_back, bit present); /*verilator no_inline_task*/
    line_model_t    model;
    tsy_tc_fields_t tc_fields;
    tsy_hf_fields_t hf_fields;
    tsy_tc_rsp_t    tc_answer;
    tsy_hf_rsp_t    hf_answer;
    model               = '{default: 0};
    model.local_line    = local_line;
    model.present       = present;
    model.tokens        = tokens;
    model.owner         = owner;
    model.write_pending = write_pending;
    model.data          = line_pattern(addr);
    model.dirty         = owner && chance(50);
    model.cluster_dirty = chance(30);
    model.mem_dirty     = chance(40);
    model.writing_back  = writing_back;
    if (!local_line && present) begin
      model.presence                    = only_responsible ? '0 : (16'($urandom()) | 16'h0001);
      model.responsible                 = $urandom_range(NUM_CLUSTERS - 1);
      model.presence[model.responsible] = 1'b1;
      model.resp_valid                  = resp_valid;
      tc_fields                         = '0;
      tc_fields.tokens                  = TOKEN_W'(tokens);
      tc_fields.owner                   = owner;
      tc_fields.dirty                   = model.dirty;
      tc_fields.presence                = model.presence;
      tc_fields.responsible             = CLUSTER_W'(model.responsible);
      tc_fields.resp_valid              = resp_valid;
      tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, tc_answer);
      check(tc_answer.status == TRS_ALLOCATED, $sformatf(
            "set up %h: %s", addr, tc_answer.status.name()));
      tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), tc_fields, tc_answer);
    end else if (!local_line) begin
      model.tokens = 0;
      model.owner  = 1'b0;
    end else if (present) begin
      hf_fields.tokens        = TOKEN_W'(tokens);
      hf_fields.owner         = owner;
      hf_fields.write_pending = write_pending;
      hf_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, hf_answer);
      check(hf_answer.status == TRS_ALLOCATED, $sformatf("set up %h", addr));
      hf_op(TOP_RELEASE, addr, tracker_agent(TRACKER), hf_fields, hf_answer);
    end else begin
      model.tokens = NUM_TOKENS;
      model.owner  = 1'b1;
    end
    lines[addr] = model;
  endtask

  int next_tag;

  // Sources and tags rotate, so a pair comes back only after every other.
  // Tags below PT_ENTRIES are left to the forwards, which use the slot.
  task automatic send_request(addr_t addr, bit write); /*verilator no_inline_task*/
    tsy_hdr_t                header;
    int                      key;
    logic     [SOCKET_W-1:0] src;
    logic     [   TAG_W-1:0] tag;
    src           = 3'(SOCKET + 1 + (next_tag % (NUM_SOCKETS - 1)));
    tag           = TAG_W'(PT_ENTRIES + (next_tag / (NUM_SOCKETS - 1)) % (256 - PT_ENTRIES));
    key           = request_key(src, tag);
    header        = '0;
    header.cls    = CLS_REQ;
    header.lane   = lane_of(addr);
    header.opcode = write ? OP_GETM : OP_GETS;
    header.src    = src;
    header.bcast  = 1'b1;
    header.tag    = tag;
    header.addr   = addr;
    next_tag++;
    requests[key] = '{addr: addr, write: write, persistent: 1'b0, default: 0};
    source_q[lane_of(addr) * LANE_SINKS + $urandom_range(LANE_SINKS - 1)].push_back(header);
  endtask

  function automatic int backlog(); /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int s = 0; s < RQE_SOURCES; s++) count += source_q[s].size();
    return count;
  endfunction

  task automatic wait_idle(); /*verilator no_inline_task*/
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (idle && (read_q.size() == 0) && (snoop_q.size() == 0) && (write_ack_q.size() == 0)
          && (backlog() == 0)
          && (action_q.size() == 0)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // ===========================================================================
  // Final state of every line against what was sent
  // ===========================================================================

  task automatic check_lines(); /*verilator no_inline_task*/
    tsy_tc_rsp_t tc_answer;
    tsy_hf_rsp_t hf_answer;
    int          tokens;
    bit          owner;
    foreach (lines[addr]) begin
      if (lines[addr].local_line) begin
        hf_op(TOP_LOOKUP, addr, '0, '0, hf_answer);
        tokens = (hf_answer.status == TRS_MISS) ? NUM_TOKENS : int'(hf_answer.fields.tokens);
        owner  = (hf_answer.status == TRS_MISS) ? 1'b1 : hf_answer.fields.owner;
        check(hf_answer.status == TRS_MISS || hf_answer.agent.kind == AGK_NONE, $sformatf(
              "line %h still bound", addr));
        check(
            hf_answer.status == TRS_MISS
              || hf_answer.fields.write_pending == lines[addr].write_pending,
            $sformatf("write-pending of line %h changed", addr));
      end else begin
        tc_op(TOP_LOOKUP, addr, '0, '0, tc_answer);
        tokens = (tc_answer.status == TRS_MISS) ? 0 : int'(tc_answer.fields.tokens);
        owner  = (tc_answer.status == TRS_MISS) ? 1'b0 : tc_answer.fields.owner;
        check(tc_answer.status == TRS_MISS || tc_answer.agent.kind == AGK_NONE, $sformatf(
              "line %h still bound", addr));
        if (tc_answer.status != TRS_MISS) begin
          check(tc_answer.fields.presence == lines[addr].presence, $sformatf(
                "presence of line %h: %h, model %h",
                addr,
                tc_answer.fields.presence,
                lines[addr].presence
                ));
          check(tc_answer.fields.dirty == (tc_answer.fields.owner && lines[addr].dirty), $sformatf(
                "dirty flag of line %h: %0d with owner token %0d, model %0d",
                addr,
                tc_answer.fields.dirty,
                tc_answer.fields.owner,
                lines[addr].dirty
                ));
        end else begin
          check(lines[addr].presence == '0 || !lines[addr].present, $sformatf(
                "line %h freed with copies", addr));
        end
      end
      check(tokens + lines[addr].sent_tokens == lines[addr].tokens, $sformatf(
            "tokens of line %h: %0d kept, %0d sent, %0d before",
            addr,
            tokens,
            lines[addr].sent_tokens,
            lines[addr].tokens
            ));
      check(int'(owner) + lines[addr].sent_owner == int'(lines[addr].owner), $sformatf(
            "owner token of line %h", addr));
    end
    foreach (requests[key]) begin
      check(requests[key].answers - (requests[key].persistent ? requests[key].redirects : 0) <= 1,
            "request answered twice");
    end
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      check(!read_open[e] && !write_open[e], $sformatf("entry %0d left a transaction open", e));
    end
  endtask

  // ===========================================================================
  // Expected answer of one request on an idle line
  // ===========================================================================

  typedef struct {
    bit answered;
    int tokens;
    bit owner;
    bit with_data;
  } outcome_t;

  function automatic outcome_t expected(line_model_t line, bit write); /*verilator no_inline_task*/
    outcome_t outcome;
    bit       data_ok;
    outcome = '{default: 0};
    data_ok = line.local_line || (line.resp_valid && !line.writing_back);
    if (line.write_pending || (line.tokens == 0)) return outcome;
    if (!write && !line.owner) return outcome;
    if (line.owner && !data_ok) return outcome;
    outcome.answered = 1'b1;
    if (!write && line.tokens >= 2) begin
      outcome.tokens    = 1;
      outcome.with_data = 1'b1;
    end else begin
      outcome.tokens    = line.tokens;
      outcome.owner     = line.owner;
      outcome.with_data = line.owner;
    end
    return outcome;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  int line_count;

  // A local line with every token home and nothing pending has no way
  function automatic bit held_in_array(bit local_line, int tokens, bit owner, bit write_pending); /*verilator no_inline_task*/
    if (local_line) begin
      return !(tokens == NUM_TOKENS && owner && !write_pending);
    end
    return tokens != 0;
  endfunction

  // Every row of the token tables, one request at a time
  task automatic test_table(); /*verilator no_inline_task*/
    addr_t    addr;
    outcome_t outcome;
    int       index;
    bit       write;
    index = 0;
    for (int local_line = 0; local_line < 2; local_line++) begin
      for (int tokens = 0; tokens <= NUM_TOKENS; tokens++) begin
        for (int owner = 0; owner < 2; owner++) begin
          for (int variant = 0; variant < 4; variant++) begin
            for (int w = 0; w < 2; w++) begin
              if (owner && tokens == 0) continue;
              if (tokens == NUM_TOKENS && !owner) continue;
              if (local_line && tokens == NUM_TOKENS && variant != 0) continue;
              if (!local_line && tokens == 0 && variant != 0) continue;
              write = w[0];
              addr  = make_addr(local_line[0], index++);
              setup_line(addr, local_line[0], tokens, owner[0], local_line[0] && (variant == 3),
                         variant != 1, !local_line[0] && (variant == 2), held_in_array(
                         local_line[0], tokens, owner[0], 1'b0));
              outcome = expected(lines[addr], write);
              send_request(addr, write);
              wait_idle();
              check(lines[addr].answers == int'(outcome.answered), $sformatf(
                    "line %h local %0d tokens %0d owner %0d variant %0d write %0d: %0d answers",
                    addr,
                    local_line,
                    tokens,
                    owner,
                    variant,
                    write,
                    lines[addr].answers
                    ));
              if (outcome.answered && lines[addr].answers == 1) begin
                check(
                    lines[addr].sent_tokens == outcome.tokens
                      && lines[addr].sent_owner == int'(outcome.owner),
                    $sformatf(
                    "line %h sent %0d tokens owner %0d, expected %0d owner %0d",
                    addr,
                    lines[addr].sent_tokens,
                    lines[addr].sent_owner,
                    outcome.tokens,
                    outcome.owner
                    ));
                if (local_line) begin
                  check(
                      lines[addr].last_read == ((!write && tokens >= 2) ? MREQ_READ_SHARED
                                                                         : MREQ_READ_UNIQUE),
                      $sformatf("read opcode of line %h", addr));
                end
              end
            end
          end
        end
      end
    end
    line_count = index;
  endtask

  // Remote requests behind a tracker, woken by its done pulse or timed out
  task automatic test_defer(); /*verilator no_inline_task*/
    tsy_tc_rsp_t tc_answer;
    tsy_hf_rsp_t hf_answer;
    addr_t       remote_addr;
    addr_t       local_addr;
    remote_addr = make_addr(1'b0, 1);
    local_addr  = make_addr(1'b1, 2);
    setup_line(remote_addr, 1'b0, 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1);
    setup_line(local_addr, 1'b1, 5, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);

    // Woken by the tracker
    tc_op(TOP_ACQUIRE, remote_addr, tracker_agent(TRACKER), '0, tc_answer);
    hf_op(TOP_ACQUIRE, local_addr, tracker_agent(TRACKER + 1), '0, hf_answer);
    send_request(remote_addr, 1'b1);
    send_request(local_addr, 1'b0);
    repeat (100) @(posedge clk);
    check(!idle && answered_packets == 0, "deferred requests answered early");
    tc_op(TOP_RELEASE, remote_addr, tracker_agent(TRACKER), tc_answer.fields, tc_answer);
    hf_op(TOP_RELEASE, local_addr, tracker_agent(TRACKER + 1), hf_answer.fields, hf_answer);
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER + 1));
    repeat (40) @(posedge clk);
    check(answered_packets == 2, $sformatf("woken requests answered: %0d", answered_packets));
    wait_idle();

    // Timed out while the tracker holds the line
    lines.delete();
    remote_addr = make_addr(1'b0, 3);
    setup_line(remote_addr, 1'b0, 4, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    tc_op(TOP_ACQUIRE, remote_addr, tracker_agent(TRACKER), '0, tc_answer);
    send_request(remote_addr, 1'b1);
    repeat (int'(req_timeout) + 300) @(posedge clk);
    check(idle, "timed-out request still holds an entry");
    tc_op(TOP_RELEASE, remote_addr, tracker_agent(TRACKER), tc_answer.fields, tc_answer);
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
    wait_idle();
    check(lines[remote_addr].answers == 0, "timed-out request answered");
  endtask

  // A home snoop cancels an entry while its read waits at the home
  task automatic test_cancel(); /*verilator no_inline_task*/
    addr_t addr;
    int    entry;
    int    found;
    tsy_rqe_cancel_t request;
    for (int round = 0; round < 4; round++) begin
      lines.delete();
      addr = make_addr(1'b1, 10 + round);
      setup_line(addr, 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
      lines[addr].mem_dirty = round[0];
      hold_reads = 1'b1;
      send_request(addr, round < 2);
      found = 0;
      while (!found) begin
        @(posedge clk);
        for (int e = 0; e < RQE_ENTRIES; e++) begin
          if (read_open[e] && read_addr[e] == addr) begin
            found = 1;
            entry = e;
          end
        end
      end
      request.entry = RQE_IDX_W'(entry);
      // The last round names another line, which is ignored
      request.addr  = (round == 3) ? addr + 1 : addr;
      cancel_q.push_back(request);
      repeat (10) @(posedge clk);
      hold_reads  = 1'b0;
      writes_seen = 0;
      wait_idle();
      if (round == 3) begin
        check(lines[addr].answers == 1, "request with a cancel of another line not answered");
      end else begin
        check(lines[addr].answers == 0, "cancelled request answered");
        check(writes_seen == int'(round[0]), $sformatf(
              "cancel round %0d wrote %0d lines", round, writes_seen));
        // The tokens went back home, as the final check sees
      end
      check_lines();
    end
  endtask

  // Reads of local lines cost the home filter one acquire and one release
  // each, whether they take tokens or nothing, and an entry is free once its
  // release has entered the bank, without waiting for the answer
  task automatic test_home_ops(); /*verilator no_inline_task*/
    addr_t addrs[$];
    addr_t addr;
    int    tokens;
    for (int i = 0; i < 96; i++) begin
      addr   = make_addr(1'b1, 7000 + i);
      tokens = (i < 64) ? NUM_TOKENS - (i % 4) : 0;
      setup_line(addr, 1'b1, tokens, tokens != 0, 1'b0, 1'b1, 1'b0, held_in_array(
                 1'b1, tokens, tokens != 0, 1'b0));
      addrs.push_back(addr);
    end
    wait_idle();
    hf_acquires      = 0;
    hf_writes        = 0;
    hf_releases      = 0;
    released_entries = 0;
    longest_hold     = 0;
    foreach (addrs[i]) begin
      send_request(addrs[i], 1'b0);
      if (chance(50)) @(posedge clk);
    end
    wait_idle();
    check(hf_acquires == addrs.size() && hf_releases == addrs.size() && hf_writes == 0,
          $sformatf("%0d reads: %0d acquires, %0d writes, %0d releases", addrs.size(),
                    hf_acquires, hf_writes, hf_releases));
    check(released_entries == addrs.size() && longest_hold <= 2, $sformatf(
          "%0d entries freed after their release, the longest %0d cycles later",
          released_entries, longest_hold));
    foreach (addrs[i]) begin
      check(lines[addrs[i]].answers == int'(i < 64), $sformatf(
            "read of line %h: %0d answers", addrs[i], lines[addrs[i]].answers));
    end
  endtask

  // A home snoop that finds a local line bound to an entry that has handed
  // its data and all eight tokens to the data stage: the cancel is ignored,
  // the snoop's acquire finds the way busy until the entry releases, and
  // then reads the true home count. In the first round the response waits
  // in the data stage, in the second it has left.
  task automatic test_handover(); /*verilator no_inline_task*/
    addr_t           addr;
    int              entry;
    int              found;
    int              tries;
    tsy_rqe_cancel_t request;
    tsy_hf_rsp_t     answer;
    int              home_tracker;
    home_tracker = TRK_HOME_BASE + 1;
    for (int round = 0; round < 2; round++) begin
      lines.delete();
      addr = make_addr(1'b1, 20 + round);
      setup_line(addr, 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
      hold_inject = (round == 0);
      writes_seen = 0;
      send_request(addr, 1'b1);
      if (round == 0) begin
        do @(posedge clk); while (!(inject_valid && inject.hdr.addr == addr));
      end else begin
        do @(posedge clk); while (lines[addr].answers == 0);
      end
      found = 0;
      for (int e = 0; e < RQE_ENTRIES; e++) begin
        if (read_addr[e] == addr) begin
          found++;
          entry = e;
        end
      end
      check(found == 1, $sformatf("entry of line %h not found", addr));
      request.entry = RQE_IDX_W'(entry);
      request.addr  = addr;
      cancel_q.push_back(request);
      repeat (10) @(posedge clk);

      // The snoop's acquire is refused while the entry holds the way
      if (round == 0) begin
        hf_op(TOP_ACQUIRE, addr, tracker_agent(home_tracker), '0, answer);
        check(answer.status == TRS_BUSY && answer.agent.kind == AGK_ENGINE
              && answer.agent.index == AGENT_IDX_W'(entry), $sformatf(
              "snoop acquire beside a handed-over entry: %s", answer.status.name()));
        hold_inject = 1'b0;
      end
      tries = 0;
      do begin
        hf_op(TOP_ACQUIRE, addr, tracker_agent(home_tracker), '0, answer);
        if (answer.status != TRS_ACQUIRED) repeat (8) @(posedge clk);
        tries++;
      end while (answer.status != TRS_ACQUIRED && tries < 100);
      check(answer.status == TRS_ACQUIRED, "snoop acquire after the release");
      check(answer.fields.tokens == '0 && !answer.fields.owner && !answer.fields.write_pending,
            $sformatf("home count after the release: %0d tokens, owner %0d",
                      answer.fields.tokens, answer.fields.owner));
      hf_op(TOP_RELEASE, addr, tracker_agent(home_tracker), answer.fields, answer);
      tracker_done_q.push_back(TRK_IDX_W'(home_tracker));
      wait_idle();
      check(lines[addr].answers == 1 && lines[addr].sent_tokens == NUM_TOKENS
            && lines[addr].sent_owner == 1 && writes_seen == 0, $sformatf(
            "handed-over entry, round %0d: %0d answers %0d tokens %0d writes", round,
            lines[addr].answers, lines[addr].sent_tokens, writes_seen));
      check_lines();
    end
  endtask

  // Many requests on shared lines from every lane, with random stalls
  task automatic test_random(int count); /*verilator no_inline_task*/
    addr_t addrs[$];
    addr_t addr;
    bit    local_line;
    int    tokens;
    bit    owner;
    bit    write_pending;
    for (int i = 0; i < 160; i++) begin
      local_line    = chance(45);
      tokens        = $urandom_range(NUM_TOKENS);
      owner         = (tokens == NUM_TOKENS) || (tokens != 0 && chance(60));
      write_pending = local_line && chance(10);
      addr          = make_addr(local_line, 100 + i);
      setup_line(addr, local_line, tokens, owner, write_pending, chance(90), !local_line && chance(
                 10), held_in_array(local_line, tokens, owner, write_pending));
      addrs.push_back(addr);
    end
    for (int i = 0; i < count; i++) begin
      // Tags come round again after 1792 requests, so the queue is held well
      // below that to avoid sending a tag whose first request is still queued
      while (backlog() >= BACKLOG) begin
        @(posedge clk);
      end
      send_request(addrs[$urandom_range(addrs.size()-1)], chance(50));
      if (chance(30)) @(posedge clk);
      // Trackers finishing now and then wake deferred entries
      if (chance(2)) tracker_done_q.push_back(TRK_IDX_W'($urandom_range(TRK_ENTRIES - 1)));
    end
    wait_idle();
  endtask

  // Requests for uniformly drawn lines on every sink, most of them remote
  // lines that this socket does not hold, then reads of held lines that
  // each take an entry
  task automatic test_throughput(); /*verilator no_inline_task*/
    addr_t addr;
    int    taken;
    int    start;
    int    index;
    int    local_count;
    bit    drained;
    real   rate;
    local_count = 0;
    // Requester tags come round again after 1792 requests
    for (int i = 0; i < RQE_SOURCES * 280; i++) begin
      addr = addr_t'({$urandom(), $urandom()}) & addr_t'(32'h3FFF_FFFF);
      if (lines.exists(addr)) continue;
      if (addr[8:6] == SOCKET) begin
        setup_line(addr, 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
        local_count++;
      end else begin
        lines[addr] = '{default: 0};
        lines[addr].data = line_pattern(addr);
      end
      send_request(addr, chance(50));
    end

    // Measured while every sink still has requests waiting
    start   = cycle;
    taken   = accepted;
    drained = 1'b0;
    while (!drained) begin
      @(posedge clk);
      for (int s = 0; s < RQE_SOURCES; s++) drained |= (source_q[s].size() == 0);
    end
    rate = real'(accepted - taken) / real'(cycle - start);
    $display("intake: %0d requests (%0d local lines) taken in %0d cycles, %0.2f a cycle",
             accepted - taken, local_count, cycle - start, rate);
    check(rate >= 3.5, "intake below 3.5 requests a cycle");
    wait_idle();

    for (int i = 0; i < 64; i++) begin
      addr = make_addr(1'b1, 2000 + i);
      setup_line(addr, 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
    end
    // Latency of one local read on an idle engine
    addr = make_addr(1'b1, 1900);
    setup_line(addr, 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
    send_request(addr, 1'b0);
    wait_idle();
    $display("latency: request taken to local read offered in %0d cycles",
             read_cycle - accept_cycle);

    start = answered_packets;
    index = cycle;
    foreach (lines[a]) begin
      if (lines[a].local_line) begin
        for (int r = 0; r < 4; r++) send_request(a, 1'b0);
      end
    end
    wait_idle();
    rate = real'(answered_packets - start) / real'(cycle - index);
    $display("entries: %0d local reads answered in %0d cycles, %0.2f a cycle",
             answered_packets - start, cycle - index, rate);
  endtask

  // ===========================================================================
  // Persistent requests of other sockets
  // ===========================================================================

  localparam logic [SOCKET_W-1:0] REQUESTER = 3'd5;

  // Tokens a forwarding entry sends by the persistent rows of the token tables
  function automatic outcome_t forward_expected(line_model_t line, bit write); /*verilator no_inline_task*/
    outcome_t outcome;
    bit       data_ok;
    bit       others;
    outcome = '{default: 0};
    data_ok = line.local_line || (line.resp_valid && !line.writing_back);
    others  = (line.presence & ~(16'(1) << line.responsible)) != '0;
    if (line.write_pending || (line.tokens == 0)) return outcome;
    if (!write && !line.owner) return outcome;
    if (line.owner && !data_ok) return outcome;
    outcome.answered = 1'b1;
    outcome.owner    = line.owner;
    outcome.with_data = line.owner;
    if (write || line.tokens == 1 || (!line.local_line && !others)) begin
      outcome.tokens = line.tokens;
    end else begin
      outcome.tokens = 1;
    end
    return outcome;
  endfunction

  function automatic int redirected_reads(addr_t addr); /*verilator no_inline_task*/
    int count;
    count = 0;
    foreach (requests[key]) begin
      if (!requests[key].persistent && (requests[key].addr == addr)
          && (requests[key].answers == 1) && (requests[key].redirects == 1)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int forward_key(logic [SOCKET_W-1:0] socket, int slot); /*verilator no_inline_task*/
    return request_key(socket, TAG_W'(slot));
  endfunction

  // Action of the persistent table, and the answer it expects when another
  // socket's request is active
  task automatic send_action(addr_t addr, bit active, logic [SOCKET_W-1:0] socket, int slot,
                             bit write); /*verilator no_inline_task*/
    tsy_ptable_action_t item;
    item.addr   = addr;
    item.active = active;
    item.socket = socket;
    item.slot   = PSLOT_W'(slot);
    item.write  = write;
    action_q.push_back(item);
    if (active && (socket != SOCKET)) begin
      requests[forward_key(socket, slot)] = '{
          addr: addr,
          write: write,
          persistent: 1'b1,
          default: 0
      };
    end
  endtask

  // Waits for the count of yields (or answers) to reach a value
  task automatic wait_for(bit answers, int value, int limit, string what); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (((answers ? answered_packets : yields.size()) < value) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check((answers ? answered_packets : yields.size()) >= value, $sformatf(
          "%s not seen within %0d cycles", what, limit));
  endtask

  // Wakes that must come from a done pulse are started just after a poll of
  // the deferred entries, so the next poll is 256 cycles away
  task automatic wait_after_poll(); /*verilator no_inline_task*/
    do @(posedge clk); while (!u_dut.u_entries.poll);
    @(posedge clk);
  endtask

  // A held forward is watched past the request timeout and through two polls
  // of the deferred entries, each of which tries the line again, and then
  // for as long as an answer takes to leave after a wake
  task automatic watch_hold(); /*verilator no_inline_task*/
    int waited;
    int polls;
    waited = 0;
    polls  = 0;
    while ((polls < 2) || (waited < int'(req_timeout))) begin
      @(posedge clk);
      waited++;
      if (u_dut.u_entries.poll) polls++;
    end
    repeat (ANSWER_WAIT) @(posedge clk);
  endtask

  // Every persistent row of the token tables, one action at a time, and
  // actions that need nothing
  task automatic test_forward(); /*verilator no_inline_task*/
    addr_t    addr;
    outcome_t outcome;
    int       index;
    bit       write;
    int       sent_before;
    index = 0;
    for (int local_line = 0; local_line < 2; local_line++) begin
      for (int tokens = 0; tokens <= NUM_TOKENS; tokens++) begin
        for (int owner = 0; owner < 2; owner++) begin
          for (int variant = 0; variant < 5; variant++) begin
            for (int w = 0; w < 2; w++) begin
              if (owner && tokens == 0) continue;
              if (tokens == NUM_TOKENS && !owner) continue;
              if (local_line && variant != 0 && variant != 3) continue;
              if (local_line && tokens == NUM_TOKENS && variant != 0) continue;
              if (!local_line && tokens == 0 && variant != 0) continue;
              write            = w[0];
              addr             = make_addr(local_line[0], 3000 + index++);
              only_responsible = !local_line[0] && (variant == 4);
              setup_line(addr, local_line[0], tokens, owner[0], local_line[0] && (variant == 3),
                         variant != 1, !local_line[0] && (variant == 2), held_in_array(
                         local_line[0], tokens, owner[0], local_line[0] && (variant == 3)));
              only_responsible = 1'b0;
              outcome = forward_expected(lines[addr], write);
              send_action(addr, 1'b1, REQUESTER, index % PT_ENTRIES, write);
              sent_before = answered_packets;

              // Write-pending holds the forward back until it clears
              if (local_line && variant == 3) begin
                watch_hold();
                check(answered_packets == sent_before, $sformatf(
                      "line %h forwarded while write-pending", addr));
                clear_write_pending(addr);
                lines[addr].write_pending = 1'b0;
                outcome = forward_expected(lines[addr], write);
              end

              // An owner token whose copy is being written back holds the
              // forward until a later action of the line, here its end
              if (!local_line && owner && !(lines[addr].resp_valid && !lines[addr].writing_back))
              begin
                watch_hold();
                check(answered_packets == sent_before && !idle, $sformatf(
                      "line %h: forward without data not held", addr));
                send_action(addr, 1'b0, REQUESTER, index % PT_ENTRIES, write);
              end
              wait_idle();
              check(lines[addr].answers == int'(outcome.answered), $sformatf(
                    "forward line %h local %0d tokens %0d owner %0d variant %0d write %0d: %0d answers",
                    addr,
                    local_line,
                    tokens,
                    owner,
                    variant,
                    write,
                    lines[addr].answers
                    ));
              if (outcome.answered && lines[addr].answers == 1) begin
                check(
                    lines[addr].sent_tokens == outcome.tokens
                      && lines[addr].sent_owner == int'(outcome.owner),
                    $sformatf(
                    "forward line %h sent %0d tokens owner %0d, expected %0d owner %0d",
                    addr,
                    lines[addr].sent_tokens,
                    lines[addr].sent_owner,
                    outcome.tokens,
                    outcome.owner
                    ));
                if (local_line) begin
                  check(
                      lines[addr].last_read == ((!write && lines[addr].tokens >= 2)
                                                ? MREQ_READ_SHARED : MREQ_READ_UNIQUE),
                      $sformatf("read opcode of forwarded line %h", addr));
                end
              end
            end
          end
        end
      end
    end

    // No active entry, or the own socket's: nothing is sent or bound
    for (int round = 0; round < 4; round++) begin
      addr = make_addr(round[0], 3900 + round);
      setup_line(addr, round[0], 4, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
      send_action(addr, round[1], SOCKET, 1, 1'b1);
      send_action(addr, 1'b0, REQUESTER, 2, 1'b1);
      wait_idle();
      check(lines[addr].answers == 0, $sformatf("action without a request answered %h", addr));
    end
    line_count = index;
  endtask

  // The responsible copy has sent its write-back when a request needs its
  // data. The snoop returns none, and the write-back that follows applies
  // the rule for a leaving copy to what the token cache holds. The
  // expected outcome is taken from the cluster model alone.
  task automatic test_failed_snoop(); /*verilator no_inline_task*/
    tsy_tc_rsp_t             answer;
    tsy_tc_fields_t          fields;
    tsy_tc_fields_t          after;
    line_model_t             model;
    addr_t                   addr;
    logic [NUM_CLUSTERS-1:0] others;
    int                      leaving;
    int                      other;
    int                      index;
    int                      home_tokens;
    bit                      home_owner;
    int                      expect_home;
    bit                      resp_leaving;
    index = 0;
    for (int tokens = 1; tokens <= 4; tokens++) begin
      for (int kind = 0; kind < 3; kind++) begin
        addr    = make_addr(1'b0, 4000 + index);
        leaving = $urandom_range(NUM_CLUSTERS - 1);
        other   = (leaving + 1 + $urandom_range(NUM_CLUSTERS - 2)) % NUM_CLUSTERS;

        // Owner token with the responsible copy and one other copy
        model               = '{default: 0};
        model.present       = 1'b1;
        model.tokens        = tokens;
        model.owner         = 1'b1;
        model.dirty         = chance(50);
        model.cluster_dirty = 1'b1;
        model.data          = line_pattern(addr);
        model.writing_back  = 1'b1;
        model.resp_valid    = 1'b1;
        model.responsible   = leaving;
        model.presence      = (NUM_CLUSTERS'(1) << leaving) | (NUM_CLUSTERS'(1) << other);
        fields              = '0;
        fields.tokens       = TOKEN_W'(tokens);
        fields.owner        = 1'b1;
        fields.dirty        = model.dirty;
        fields.presence     = model.presence;
        fields.responsible  = CLUSTER_W'(leaving);
        fields.resp_valid   = 1'b1;
        tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, answer);
        check(answer.status == TRS_ALLOCATED, $sformatf("set up %h", addr));
        tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), fields, answer);
        lines[addr] = model;

        // A read, a write, or another socket's persistent read
        if (kind < 2) begin
          send_request(addr, kind[0]);
          wait_idle();
        end else begin
          send_action(addr, 1'b1, REQUESTER, index % PT_ENTRIES, 1'b0);
          repeat (ANSWER_WAIT) @(posedge clk);
        end
        check(lines[addr].answers == 0, $sformatf(
              "line %h kind %0d tokens %0d answered without the copy's data", addr, kind, tokens));

        // The write-back of the leaving copy
        do begin
          tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, answer);
          if (answer.status != TRS_ACQUIRED) repeat (8) @(posedge clk);
        end while (answer.status != TRS_ACQUIRED);
        fields       = answer.fields;
        others       = fields.presence & ~(NUM_CLUSTERS'(1) << leaving);
        resp_leaving = fields.resp_valid && (int'(fields.responsible) == leaving);
        after        = fields;
        home_tokens  = 0;
        home_owner   = 1'b0;
        if ((others == '0) || (resp_leaving && fields.owner && (fields.tokens == 1))) begin
          home_tokens = int'(fields.tokens);
          home_owner  = fields.owner;
          after       = '0;
        end else if (resp_leaving) begin
          home_tokens        = int'(fields.owner);
          home_owner         = fields.owner;
          after.tokens       = fields.tokens - TOKEN_W'(fields.owner);
          after.owner        = 1'b0;
          after.dirty        = 1'b0;
          after.resp_valid   = 1'b0;
          after.responsible  = '0;
          after.presence     = others;
        end else begin
          after.presence = others;
        end
        tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), after, answer);
        tracker_done_q.push_back(TRK_IDX_W'(TRACKER));

        // Rule 8 on the model: the owner token goes home with the data, and
        // with every token when the leaving copy is the last or the owner
        // token is the only one
        others      = lines[addr].presence & ~(NUM_CLUSTERS'(1) << leaving);
        expect_home = ((others == '0) || (tokens == 1)) ? tokens : 1;
        check(home_owner && (home_tokens == expect_home), $sformatf(
              "line %h kind %0d tokens %0d: write-back sends %0d tokens owner %0d home, expected %0d with the owner token",
              addr, kind, tokens, home_tokens, home_owner, expect_home));
        lines[addr].sent_tokens += home_tokens;
        lines[addr].sent_owner += int'(home_owner);
        lines[addr].presence     = ((others == '0) || (tokens == 1)) ? '0 : others;
        lines[addr].writing_back = 1'b0;
        lines[addr].resp_valid   = 1'b0;

        if (kind == 2) begin
          send_action(addr, 1'b0, REQUESTER, index % PT_ENTRIES, 1'b0);
        end
        wait_idle();
        index++;
      end
    end
    line_count = index;
  endtask

  // A read of a remote line snoops the responsible copy, which is left in
  // MST_SO and hands over its dirty flag with the data. The token cache
  // keeps the owner token, and the line stays dirty when either the cache or
  // the copy had it dirty. A later write or persistent read of another
  // socket then takes the owner token with that flag.
  task automatic test_snoop_dirty(); /*verilator no_inline_task*/
    tsy_tc_rsp_t    answer;
    tsy_tc_fields_t fields;
    addr_t          addr;
    int             index;
    int             tokens;
    bit             cache_dirty;
    bit             copy_dirty;
    bit             expect_dirty;
    bit             forward;
    index = 0;
    for (int round = 0; round < 3; round++) begin
      for (int flags = 0; flags < 8; flags++) begin
        tokens       = (round == 0) ? 2 : (round == 1) ? 5 : NUM_TOKENS;
        cache_dirty  = flags[0];
        copy_dirty   = flags[1];
        forward      = flags[2];
        expect_dirty = cache_dirty || copy_dirty;
        addr         = make_addr(1'b0, 5000 + index++);
        setup_line(addr, 1'b0, tokens, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
        tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, answer);
        fields       = answer.fields;
        fields.dirty = cache_dirty;
        tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), fields, answer);
        lines[addr].dirty         = cache_dirty;
        lines[addr].cluster_dirty = copy_dirty;

        // One token with the data, the owner token stays
        send_request(addr, 1'b0);
        wait_idle();
        check(lines[addr].answers == 1 && lines[addr].sent_tokens == 1
                && lines[addr].sent_owner == 0, $sformatf(
              "line %h tokens %0d: read answered %0d times with %0d tokens owner %0d",
              addr, tokens, lines[addr].answers, lines[addr].sent_tokens,
              lines[addr].sent_owner));
        tc_op(TOP_LOOKUP, addr, '0, '0, answer);
        check(answer.status == TRS_OK && answer.fields.owner
                && (int'(answer.fields.tokens) == tokens - 1), $sformatf(
              "line %h tokens %0d: %s with %0d tokens owner %0d after the read",
              addr, tokens, answer.status.name(), answer.fields.tokens, answer.fields.owner));
        check(answer.fields.dirty == expect_dirty, $sformatf(
              "line %h cache dirty %0d copy dirty %0d: kept dirty %0d after the read",
              addr, cache_dirty, copy_dirty, answer.fields.dirty));

        // The owner token leaves with the flag
        if (forward) begin
          send_action(addr, 1'b1, REQUESTER, index % PT_ENTRIES, 1'b0);
          wait_idle();
          send_action(addr, 1'b0, REQUESTER, index % PT_ENTRIES, 1'b0);
        end else begin
          send_request(addr, 1'b1);
        end
        wait_idle();
        check(lines[addr].answers == 2 && lines[addr].sent_owner == 1, $sformatf(
              "line %h forward %0d: owner token not sent", addr, forward));
        check(lines[addr].sent_dirty == expect_dirty, $sformatf(
              "line %h cache dirty %0d copy dirty %0d forward %0d: owner token sent with dirty %0d",
              addr, cache_dirty, copy_dirty, forward, lines[addr].sent_dirty));
      end
    end
    line_count = index;
  endtask

  // ===========================================================================
  // Full home filter sets
  // ===========================================================================

  // Local lines of one home filter set, told apart by their tag bits
  function automatic addr_t set_addr(int index); /*verilator no_inline_task*/
    addr_t addr;
    addr        = '0;
    addr[8:6]   = SOCKET;
    addr[5:3]   = 3'd5;
    addr[2:0]   = 3'd1 ^ SOCKET;
    addr[20:9]  = 12'h200 + 12'(index);
    return addr;
  endfunction

  function automatic int busy_forwards(); /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if ((u_dut.state[e] != RQE_FREE) && u_dut.entry[e].forward) count++;
    end
    return count;
  endfunction

  // Sixteen lines with tokens away fill the set, and the lines after them
  // have every token home
  task automatic fill_set(int lines_after); /*verilator no_inline_task*/
    for (int k = 0; k < HF_WAYS; k++) begin
      setup_line(set_addr(k), 1'b1, 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1);
    end
    for (int k = HF_WAYS; k < HF_WAYS + lines_after; k++) begin
      setup_line(set_addr(k), 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
    end
  endtask

  // All tokens of a filled line come home, which frees its way
  task automatic return_tokens(int index); /*verilator no_inline_task*/
    tsy_hf_rsp_t    answer;
    tsy_hf_fields_t fields;
    addr_t          addr;
    addr = set_addr(index);
    do begin
      hf_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, answer);
      if (answer.status != TRS_ACQUIRED) repeat (8) @(posedge clk);
    end while (answer.status != TRS_ACQUIRED);
    fields               = '0;
    fields.tokens        = TOKEN_W'(NUM_TOKENS);
    fields.owner         = 1'b1;
    hf_op(TOP_RELEASE, addr, tracker_agent(TRACKER), fields, answer);
    check(answer.status == TRS_FREED, $sformatf("return of line %h: %s", addr,
                                                answer.status.name()));
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
    lines[addr].tokens = NUM_TOKENS;
    lines[addr].owner  = 1'b1;
  endtask

  // A transient request that finds its set full is ignored at once, and a
  // persistent write of another socket waits on the set without polling
  // until a way is freed, which goes to it and not to a newer read
  task automatic test_set_wait(); /*verilator no_inline_task*/
    addr_t forward_line;
    addr_t read_line;
    int    start;
    fill_set(2);
    forward_line = set_addr(HF_WAYS);
    read_line    = set_addr(HF_WAYS + 1);

    // Ignored at once, with no read and no entry held
    send_request(read_line, 1'b0);
    while (backlog() > 0) @(posedge clk);
    repeat (40) @(posedge clk);
    check(idle && (lines[read_line].answers == 0) && (lines[read_line].reads == 0), $sformatf(
          "read of a full set: idle %0d, %0d answers, %0d reads", idle,
          lines[read_line].answers, lines[read_line].reads));

    // The forward acquires once and waits past three polls of the entries
    watch_addr     = forward_line;
    watch_acquires = 0;
    send_action(forward_line, 1'b1, REQUESTER, 1, 1'b1);
    start = cycle;
    while (cycle - start < 700) begin
      @(posedge clk);
      if (busy_forwards() > 1) fail("more than one forwarding entry for one line");
    end
    check((watch_acquires == 1) && (busy_forwards() == 1) && (lines[forward_line].answers == 0),
          $sformatf("waiting forward: %0d acquires, %0d entries, %0d answers", watch_acquires,
                    busy_forwards(), lines[forward_line].answers));

    // A read while the forward waits is ignored, and so is one sent with
    // the freed way
    send_request(read_line, 1'b0);
    repeat (60) @(posedge clk);
    return_tokens(0);
    send_request(read_line, 1'b0);
    start = cycle;
    while ((lines[forward_line].answers == 0) && (cycle - start < 200)) @(posedge clk);
    check(lines[forward_line].answers == 1 && lines[forward_line].sent_tokens == NUM_TOKENS,
          $sformatf("forward after the freed way: %0d answers %0d tokens in %0d cycles",
                    lines[forward_line].answers, lines[forward_line].sent_tokens, cycle - start));
    wait_idle();
    check(lines[read_line].answers == 0, "a read of the waited set took the freed way");
    line_count = HF_WAYS + 2;
  endtask

  // At most four forwarding entries wait on full sets. The fifth is freed
  // and comes back with the table's next send of its action.
  task automatic test_set_wait_limit(); /*verilator no_inline_task*/
    localparam int unsigned Forwards = RQE_SET_WAITS + 1;
    addr_t forward_line;
    int    served;
    int    start;
    int    left;
    fill_set(Forwards);
    for (int f = 0; f < Forwards; f++) begin
      send_action(set_addr(HF_WAYS + f), 1'b1, 3'(SOCKET + 1 + f), 1, 1'b1);
    end
    repeat (300) @(posedge clk);
    check(busy_forwards() <= RQE_SET_WAITS, $sformatf(
          "%0d forwarding entries held on one full set", busy_forwards()));

    // Every freed way serves one waiting forward
    for (int k = 0; k < RQE_SET_WAITS; k++) begin
      return_tokens(k);
      start = cycle;
      do begin
        @(posedge clk);
        served = 0;
        for (int f = 0; f < Forwards; f++) served += lines[set_addr(HF_WAYS + f)].answers;
      end while ((served < k + 1) && (cycle - start < 300));
      repeat (20) @(posedge clk);
      check(served == k + 1, $sformatf("%0d forwards served after %0d freed ways", served, k + 1));
    end

    // The table sends the last action again
    left = -1;
    for (int f = 0; f < Forwards; f++) begin
      if (lines[set_addr(HF_WAYS + f)].answers == 0) left = f;
    end
    check(left >= 0, "no forward left to serve");
    if (left >= 0) begin
      forward_line = set_addr(HF_WAYS + left);
      send_action(forward_line, 1'b1, 3'(SOCKET + 1 + left), 1, 1'b1);
      repeat (100) @(posedge clk);
      return_tokens(RQE_SET_WAITS);
      start = cycle;
      while ((lines[forward_line].answers == 0) && (cycle - start < 300)) @(posedge clk);
      check(lines[forward_line].answers == 1, "last forward not served after its re-send");
    end
    wait_idle();
    check(most_set_waits <= RQE_SET_WAITS, $sformatf("%0d entries waited on sets at once",
                                                     most_set_waits));
    line_count = HF_WAYS + Forwards;
  endtask

  // Every way of a full set is bound to a home entry, so the forward's
  // acquire can name no victim. The home entries then release with their
  // tokens still away, which frees no way, and the forward must acquire
  // again at once to name its victim rather than wait for the backstop.
  task automatic test_forward_no_victim(); /*verilator no_inline_task*/
    localparam int unsigned HomeEntry = TRK_ENTRIES - TRK_SNOOP_RSV;
    tsy_hf_rsp_t    answer;
    tsy_hf_fields_t fields;
    addr_t          forward_line;
    int             start;
    fill_set(1);
    forward_line = set_addr(HF_WAYS);
    for (int k = 0; k < HF_WAYS; k++) begin
      hf_op(TOP_ACQUIRE, set_addr(k), tracker_agent(HomeEntry + k), '0, answer);
      check(answer.status == TRS_ACQUIRED, $sformatf("bind of line %h: %s", set_addr(k),
                                                     answer.status.name()));
    end

    watch_addr     = forward_line;
    watch_acquires = 0;
    send_action(forward_line, 1'b1, REQUESTER, 1, 1'b1);
    start = cycle;
    while ((set_waits() == 0) && (cycle - start < 200)) @(posedge clk);
    check(set_waits() == 1, "forward of a set with every way bound does not wait on it");
    repeat (40) @(posedge clk);

    // Releases that leave the tokens away
    for (int k = 0; k < HF_WAYS; k++) begin
      fields        = '0;
      fields.tokens = TOKEN_W'(3);
      hf_op(TOP_RELEASE, set_addr(k), tracker_agent(HomeEntry + k), fields, answer);
      check(answer.status == TRS_OK, $sformatf("release of line %h: %s", set_addr(k),
                                               answer.status.name()));
      home_done_q.push_back(TRK_IDX_W'(HomeEntry + k));
    end
    start = cycle;
    while ((watch_acquires < 2) && (cycle - start < ANSWER_WAIT)) @(posedge clk);
    check(watch_acquires == 2, $sformatf(
          "forward acquired %0d times within %0d cycles of the releases", watch_acquires,
          ANSWER_WAIT));

    // The recall of the named victim frees a way, which serves the forward
    return_tokens(0);
    start = cycle;
    while ((lines[forward_line].answers == 0) && (cycle - start < 2 * ANSWER_WAIT)) begin
      @(posedge clk);
    end
    check((lines[forward_line].answers == 1) && (lines[forward_line].sent_tokens == NUM_TOKENS),
          $sformatf("forward after the recall: %0d answers %0d tokens in %0d cycles",
                    lines[forward_line].answers, lines[forward_line].sent_tokens, cycle - start));
    wait_idle();
    line_count = HF_WAYS + 1;
  endtask

  // A way of the set is freed while the forward's full answer waits in the
  // response queue. The freed-way event comes before the entry waits, and
  // the entry must still acquire again at once.
  task automatic test_forward_wake_in_flight(); /*verilator no_inline_task*/
    addr_t forward_line;
    int    start;
    fill_set(1);
    forward_line = set_addr(HF_WAYS);

    @(negedge clk);
    hold_engine_answers = 1'b1;
    watch_addr          = forward_line;
    watch_acquires      = 0;
    send_action(forward_line, 1'b1, REQUESTER, 1, 1'b1);
    start = cycle;
    while (!hf_rsp_valid[TB_HF_ENGINE] && (cycle - start < 200)) @(posedge clk);
    check(hf_rsp_valid[TB_HF_ENGINE] && (watch_acquires == 1),
          "no answer to the forward's acquire");

    // The freed way reaches the engine before the answer does
    return_tokens(0);
    repeat (10) @(posedge clk);
    @(negedge clk);
    hold_engine_answers = 1'b0;
    hold_intake   = 1'b0;
    start = cycle;
    while ((lines[forward_line].answers == 0) && (cycle - start < ANSWER_WAIT)) @(posedge clk);
    check((lines[forward_line].answers == 1) && (lines[forward_line].sent_tokens == NUM_TOKENS),
          $sformatf("forward after a way freed in flight: %0d answers %0d tokens in %0d cycles",
                    lines[forward_line].answers, lines[forward_line].sent_tokens, cycle - start));
    wait_idle();
    line_count = HF_WAYS + 1;
  endtask

  // Every entry is busy, with reads held at the home, when an action that
  // needs a new forwarding entry comes. The action behind it activates a
  // request on the line of a held read, and that read must be handed over to
  // the activated request.
  task automatic test_action_busy(); /*verilator no_inline_task*/
    localparam logic [SOCKET_W-1:0] Blocked = 3'd6;
    localparam logic [SOCKET_W-1:0] Behind = 3'd4;
    addr_t first_line;
    addr_t blocked_line;
    int    start;
    int    busy;
    hold_reads = 1'b1;
    for (int k = 0; k < RQE_ENTRIES + 1; k++) begin
      setup_line(make_addr(1'b1, 6000 + k), 1'b1, NUM_TOKENS, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
    end
    first_line   = make_addr(1'b1, 6000);
    blocked_line = make_addr(1'b1, 6000 + RQE_ENTRIES);

    // Transient reads take every transient entry, forwards the reserve
    for (int k = 0; k < RQE_TRANSIENT; k++) begin
      send_request(make_addr(1'b1, 6000 + k), 1'b0);
      while (backlog() > 0) @(posedge clk);
    end
    for (int k = 0; k < RQE_PERSIST_RSV; k++) begin
      send_action(make_addr(1'b1, 6000 + RQE_TRANSIENT + k), 1'b1, 3'(SOCKET + 1 + k % 7), k / 7,
                  1'b1);
    end
    start = cycle;
    do begin
      @(posedge clk);
      busy = 0;
      for (int e = 0; e < RQE_ENTRIES; e++) begin
        if (u_dut.state[e] == RQE_READ_WAIT) busy++;
      end
    end while ((busy < RQE_ENTRIES) && (cycle - start < 2000));
    check(busy == RQE_ENTRIES, $sformatf("%0d of %0d entries wait for reads", busy, RQE_ENTRIES));

    // One action finds no entry, and the one behind it must still apply
    send_action(blocked_line, 1'b1, Blocked, 3, 1'b1);
    send_action(first_line, 1'b1, Behind, 2, 1'b1);
    repeat (2 * ANSWER_WAIT) @(posedge clk);
    hold_reads = 1'b0;
    wait_idle();
    check(requests[forward_key(Behind, 2)].redirects == 1, $sformatf(
          "held read of line %h handed over to its own requester, not to socket %0d", first_line,
          Behind));
    check(lines[blocked_line].answers == 1, "forward of the action that found no entry");
    line_count = RQE_ENTRIES + 1;
  endtask

  // A transient write waits between its table lookup and its lookup in the
  // token cache while another socket's persistent read activates on its
  // line. The entry that it takes afterwards must not answer its requester.
  task automatic test_late_activation(); /*verilator no_inline_task*/
    localparam logic [SOCKET_W-1:0] Reader = 3'd4;
    addr_t line;
    int    key;
    int    start;
    line = make_addr(1'b0, 6200);
    setup_line(line, 1'b0, 4, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);

    @(negedge clk);
    hold_intake = 1'b1;
    send_request(line, 1'b1);
    while (backlog() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    key = -1;
    foreach (requests[k]) begin
      if (!requests[k].persistent && (requests[k].addr == line)) key = k;
    end

    send_action(line, 1'b1, Reader, 1, 1'b0);
    start = cycle;
    while ((lines[line].answers == 0) && (cycle - start < 4 * ANSWER_WAIT)) @(posedge clk);
    check(lines[line].answers == 1, "no forward to the activated read");
    repeat (2 * ANSWER_WAIT) @(posedge clk);
    @(negedge clk);
    hold_intake = 1'b0;
    wait_idle();
    check((key >= 0) && (requests[key].answers == 0), $sformatf(
          "transient write of line %h answered after socket %0d's read activated", line, Reader));
    line_count = 1;
  endtask

  // Write-pending cleared as token arrival would after the write ack
  task automatic clear_write_pending(addr_t addr); /*verilator no_inline_task*/
    tsy_hf_rsp_t    answer;
    tsy_hf_fields_t fields;
    do begin
      hf_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, answer);
      if (answer.status != TRS_ACQUIRED) repeat (8) @(posedge clk);
    end while (answer.status != TRS_ACQUIRED);
    fields               = answer.fields;
    fields.write_pending = 1'b0;
    hf_op(TOP_RELEASE, addr, tracker_agent(TRACKER), fields, answer);
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
  endtask

  // A tracker that holds the line yields, and other agents are waited for
  task automatic test_yield(); /*verilator no_inline_task*/
    tsy_tc_rsp_t tc_answer;
    tsy_hf_rsp_t hf_answer;
    tsy_agent_t  port_agent;
    addr_t       addr;
    int          home_tracker;
    int          start;
    int          entry;
    int          found;
    tsy_rqe_cancel_t request;

    // Remote line held by a miss tracker
    addr = make_addr(1'b0, 4000);
    setup_line(addr, 1'b0, 5, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, tc_answer);
    send_action(addr, 1'b1, REQUESTER, 0, 1'b1);
    wait_for(1'b0, 1, 200, "yield of a miss tracker");
    check(yields[0].entry == TRK_IDX_W'(TRACKER) && yields[0].addr == addr, "yield payload");
    repeat (50) @(posedge clk);
    check(answered_packets == 0 && yields.size() == 1, "forwarded before the tracker yielded");
    tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), tc_answer.fields, tc_answer);
    wait_after_poll();
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
    wait_for(1'b1, 1, 100, "forward after the done pulse");
    wait_idle();
    check(lines[addr].sent_tokens == 5 && lines[addr].sent_owner == 1, "forward after a yield");
    yields.delete();

    // Local line held by a home-snoop tracker, persistent read
    home_tracker = TRK_HOME_BASE + 2;
    addr = make_addr(1'b1, 4001);
    setup_line(addr, 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    hf_op(TOP_ACQUIRE, addr, tracker_agent(home_tracker), '0, hf_answer);
    send_action(addr, 1'b1, REQUESTER, 1, 1'b0);
    wait_for(1'b0, 1, 200, "yield of a home tracker");
    check(yields[0].entry == TRK_IDX_W'(home_tracker) && yields[0].addr == addr,
          "home yield payload");
    hf_op(TOP_RELEASE, addr, tracker_agent(home_tracker), hf_answer.fields, hf_answer);
    tracker_done_q.push_back(TRK_IDX_W'(home_tracker));
    wait_idle();
    check(lines[addr].sent_tokens == 1 && lines[addr].sent_owner == 1
          && lines[addr].last_read == MREQ_READ_SHARED, "persistent read of a local line");
    yields.delete();

    // A port binding outlasts the request timeout, and the forward still goes
    port_agent.kind  = AGK_PORT;
    port_agent.index = AGENT_IDX_W'(1);
    addr = make_addr(1'b0, 4002);
    setup_line(addr, 1'b0, 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1);
    tc_op(TOP_ACQUIRE, addr, port_agent, '0, tc_answer);
    send_action(addr, 1'b1, REQUESTER, 2, 1'b1);
    repeat (int'(req_timeout) + 400) @(posedge clk);
    check(yields.size() == 0 && lines[addr].answers == 0 && !idle,
          "forward behind a port binding");
    tc_op(TOP_RELEASE, addr, port_agent, tc_answer.fields, tc_answer);
    wait_idle();
    check(lines[addr].sent_tokens == 3 && lines[addr].sent_owner == 0, "forward after a port");

    // Behind an engine entry that serves a transient read
    addr = make_addr(1'b1, 4003);
    setup_line(addr, 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    hold_reads = 1'b1;
    send_request(addr, 1'b0);
    found = 0;
    while (!found) begin
      @(posedge clk);
      for (int e = 0; e < RQE_ENTRIES; e++) begin
        if (read_open[e] && read_addr[e] == addr) found = 1;
      end
    end
    send_action(addr, 1'b1, REQUESTER, 3, 1'b1);
    repeat (300) @(posedge clk);
    check(lines[addr].answers == 0 && yields.size() == 0, "forward overtook an engine entry");
    start = answered_packets;
    wait_after_poll();
    hold_reads = 1'b0;
    wait_for(1'b1, start + 2, 150, "forward after the engine entry's done pulse");
    wait_idle();
    check(lines[addr].answers == 2 && lines[addr].sent_tokens == 6 && lines[addr].sent_owner == 1,
          $sformatf("transient read then forward: %0d answers %0d tokens", lines[addr].answers,
                    lines[addr].sent_tokens));

    // The read's token and data were handed over after the activation, so
    // they go to the writer ahead of the forward's five tokens and owner
    entry = forward_key(REQUESTER, 3);
    check(requests[entry].answers == 2 && requests[entry].redirects == 1, $sformatf(
          "writer behind the engine entry: %0d answers, %0d of them redirected",
          requests[entry].answers, requests[entry].redirects));
    check(requests[entry].tokens == 6 && requests[entry].owner == 1, $sformatf(
          "writer behind the engine entry: %0d tokens, %0d owner", requests[entry].tokens,
          requests[entry].owner));
    check(redirected_reads(addr) == 1, "read behind the engine entry answered to its requester");

    // A cancel never stops a forwarding entry
    addr = make_addr(1'b1, 4004);
    setup_line(addr, 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    hold_reads = 1'b1;
    send_action(addr, 1'b1, REQUESTER, 4, 1'b1);
    found = 0;
    while (!found) begin
      @(posedge clk);
      for (int e = 0; e < RQE_ENTRIES; e++) begin
        if (read_open[e] && read_addr[e] == addr) begin
          found = 1;
          entry = e;
        end
      end
    end
    request.entry = RQE_IDX_W'(entry);
    request.addr  = addr;
    cancel_q.push_back(request);
    repeat (10) @(posedge clk);
    writes_seen = 0;
    hold_reads  = 1'b0;
    wait_idle();
    check(lines[addr].sent_tokens == 6 && lines[addr].sent_owner == 1 && writes_seen == 0,
          "cancelled forward");

    // Later actions for a waiting line replace the earlier one
    addr = make_addr(1'b0, 4005);
    setup_line(addr, 1'b0, 5, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, tc_answer);
    send_action(addr, 1'b1, 3'd6, 0, 1'b1);
    send_action(addr, 1'b1, REQUESTER, 1, 1'b0);
    wait_for(1'b0, 1, 200, "yield before a merge");
    send_action(addr, 1'b1, 3'd4, 2, 1'b0);
    repeat (50) @(posedge clk);
    tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), tc_answer.fields, tc_answer);
    tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
    wait_idle();
    check(requests[forward_key(3'd4, 2)].answers == 1 && lines[addr].sent_owner == 1,
          "latest action served");
    yields.delete();
  endtask

  // Transient requests are ignored while a persistent request is active
  task automatic test_rule3(); /*verilator no_inline_task*/
    addr_t    addr;
    addr_t    addrs[$];
    outcome_t outcomes[addr_t];
    bit       local_line;
    int       tokens;
    bit       owner;
    for (int i = 0; i < 240; i++) begin
      local_line = chance(50);
      tokens     = 1 + $urandom_range(NUM_TOKENS - 1);
      owner      = (tokens == NUM_TOKENS) || chance(70);
      addr       = make_addr(local_line, 5000 + i);
      setup_line(addr, local_line, tokens, owner, 1'b0, 1'b1, 1'b0, 1'b1);
      if (chance(50)) begin
        persist[addr] = '{
            addr: addr,
            active: 1'b1,
            socket: 3'($urandom_range(NUM_SOCKETS - 1)),
            slot: PSLOT_W'($urandom_range(PT_ENTRIES - 1)),
            write: chance(50)
        };
      end
      addrs.push_back(addr);
    end
    addrs.shuffle();
    foreach (addrs[i]) begin
      send_request(addrs[i], chance(50));
      if (chance(50)) @(posedge clk);
    end
    wait_idle();
    foreach (addrs[i]) begin
      if (persist.exists(addrs[i])) begin
        check(lines[addrs[i]].answers == 0, $sformatf(
              "request answered under a persistent request: %h", addrs[i]));
      end
    end

    // A request waiting behind a tracker is ignored once a persistent
    // request takes the line, and the forward gets every token
    for (int round = 0; round < 2; round++) begin
      tsy_tc_rsp_t tc_answer;
      tsy_hf_rsp_t hf_answer;
      int          sent_before;
      addr = make_addr(round[0], 5900 + round);
      setup_line(addr, round[0], 5, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
      if (round[0]) begin
        hf_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, hf_answer);
      end else begin
        tc_op(TOP_ACQUIRE, addr, tracker_agent(TRACKER), '0, tc_answer);
      end
      send_request(addr, 1'b1);
      repeat (60) @(posedge clk);
      yields.delete();
      send_action(addr, 1'b1, REQUESTER, round, 1'b1);
      wait_for(1'b0, 1, 200, "yield behind a waiting request");
      if (round[0]) begin
        hf_op(TOP_RELEASE, addr, tracker_agent(TRACKER), hf_answer.fields, hf_answer);
      end else begin
        tc_op(TOP_RELEASE, addr, tracker_agent(TRACKER), tc_answer.fields, tc_answer);
      end
      tracker_done_q.push_back(TRK_IDX_W'(TRACKER));
      wait_idle();
      check(lines[addr].answers == 1 && requests[forward_key(REQUESTER, round)].answers == 1
            && lines[addr].sent_tokens == 5, $sformatf(
            "waiting request under a persistent request, local %0d: %0d answers", round,
            lines[addr].answers));
      yields.delete();
    end
  endtask

  // Transient traffic with persistent requests active on some of its lines,
  // whose actions arrive repeatedly as the table's re-sends and kicks would
  // A forward whose owner token waits for a write-back stays deferred until
  // its line changes, and it tries again at every poll. Once every other
  // entry is free, the persistent request of each such line ends, as the
  // table would end it, so the entry ends too.
  task automatic end_held_forwards(outcome_t expected[addr_t]); /*verilator no_inline_task*/
    int    quiet;
    bit    settled;
    bit    ended   [addr_t];
    addr_t addr;
    quiet = 0;
    while (quiet < 300) begin
      @(posedge clk);
      settled = (read_q.size() == 0) && (snoop_q.size() == 0) && (write_ack_q.size() == 0)
                && (backlog() == 0) && (action_q.size() == 0);
      for (int e = 0; e < RQE_ENTRIES; e++) begin
        if ((u_dut.state[e] != RQE_FREE) && !u_dut.entry[e].forward) begin
          settled = 1'b0;
        end
      end
      quiet = settled ? quiet + 1 : 0;
    end
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      addr = u_dut.entry[e].addr;
      if ((u_dut.state[e] != RQE_FREE) && expected.exists(addr) && !expected[addr].answered
          && !ended.exists(addr)) begin
        ended[addr] = 1'b1;
        send_action(addr, 1'b0, SOCKET, 0, 1'b0);
      end
    end
  endtask

  task automatic test_persist_random(int count); /*verilator no_inline_task*/
    addr_t    addrs[$];
    addr_t    persisted[$];
    addr_t    addr;
    bit       local_line;
    int       tokens;
    bit       owner;
    bit       write_pending;
    outcome_t outcome;
    outcome_t expected_forward[addr_t];
    for (int i = 0; i < 160; i++) begin
      local_line    = chance(45);
      tokens        = $urandom_range(NUM_TOKENS);
      owner         = (tokens == NUM_TOKENS) || (tokens != 0 && chance(60));
      write_pending = local_line && chance(10) && (persisted.size() >= NUM_SOCKETS * PT_ENTRIES);
      addr          = make_addr(local_line, 6000 + i);
      setup_line(addr, local_line, tokens, owner, write_pending, chance(90), !local_line && chance(
                 10), held_in_array(local_line, tokens, owner, write_pending));
      addrs.push_back(addr);
      // One target a line, so each request of the table has its own tag
      if (!write_pending && (persisted.size() < (NUM_SOCKETS - 1) * PT_ENTRIES) && chance(30)) begin
        persist[addr] = '{
            addr: addr,
            active: 1'b1,
            socket: 3'(SOCKET + 1 + (persisted.size() % (NUM_SOCKETS - 1))),
            slot: PSLOT_W'(persisted.size() / (NUM_SOCKETS - 1)),
            write: chance(50)
        };
        persisted.push_back(addr);
        expected_forward[addr] = forward_expected(lines[addr], persist[addr].write);
      end
    end
    for (int i = 0; i < count; i++) begin
      while (backlog() >= BACKLOG) begin
        @(posedge clk);
      end
      send_request(addrs[$urandom_range(addrs.size()-1)], chance(50));
      if (chance(8)) begin
        addr = persisted[$urandom_range(persisted.size() - 1)];
        send_action(addr, 1'b1, persist[addr].socket, int'(persist[addr].slot),
                    persist[addr].write);
      end
      if (chance(3)) begin
        send_action(addrs[$urandom_range(addrs.size()-1)], chance(50), SOCKET, 0, chance(50));
      end
      if (chance(30)) @(posedge clk);
      if (chance(2)) tracker_done_q.push_back(TRK_IDX_W'($urandom_range(TRK_ENTRIES - 1)));
    end
    end_held_forwards(expected_forward);
    wait_idle();
    foreach (persisted[i]) begin
      addr = persisted[i];
      outcome = expected_forward[addr];
      if (requests.exists(forward_key(persist[addr].socket, int'(persist[addr].slot)))) begin
        check(lines[addr].answers == int'(outcome.answered)
              && lines[addr].sent_tokens == outcome.tokens, $sformatf(
              "persistent line %h: %0d answers %0d tokens, expected %0d answers %0d tokens",
              addr,
              lines[addr].answers,
              lines[addr].sent_tokens,
              outcome.answered,
              outcome.tokens
              ));
      end else begin
        check(lines[addr].answers == 0, $sformatf("persistent line %h answered", addr));
      end
    end
  endtask

  // ===========================================================================
  // Answers that match no open transaction
  // ===========================================================================

  // Put ahead of the held answers, so each reaches the engine at once
  task automatic stray_read(int entry, line_t data); /*verilator no_inline_task*/
    read_item_t item;
    item             = '{time_due: cycle, stray: 1'b1, data: '0};
    item.data.entry  = RQE_IDX_W'(entry);
    item.data.state  = MST_UC;
    item.data.dirty  = 1'b1;
    item.data.poison = 1'b1;
    item.data.data   = data;
    read_q.push_front(item);
  endtask

  task automatic stray_write_ack(int entry); /*verilator no_inline_task*/
    write_ack_q.push_front('{time_due: cycle, stray: 1'b1, entry: RQE_IDX_W'(entry)});
  endtask

  // Every stray answer must be taken, which returns its credit
  task automatic wait_strays(int count); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while ((strays_taken < count) && (waited < ANSWER_WAIT)) begin
      @(posedge clk);
      waited++;
    end
    check(strays_taken == count, $sformatf("%0d of %0d stray answers taken", strays_taken, count));
    repeat (5) @(posedge clk);
  endtask

  task automatic wait_state(int entry, tsy_rqe_state_e state); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while ((u_dut.state[entry] != state) && (waited < 2000)) begin
      @(posedge clk);
      waited++;
    end
    check(u_dut.state[entry] == state, $sformatf(
          "entry %0d in %s, expected %s", entry, u_dut.state[entry].name(), state.name()));
  endtask

  function automatic int read_entry(addr_t addr); /*verilator no_inline_task*/
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if (read_open[e] && (read_addr[e] == addr)) return e;
    end
    return -1;
  endfunction

  task automatic wait_read(addr_t addr, output int entry); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    entry  = read_entry(addr);
    while ((entry < 0) && (waited < 2000)) begin
      @(posedge clk);
      waited++;
      entry = read_entry(addr);
    end
    check(entry >= 0, $sformatf("no read of line %h at the home", addr));
  endtask

  task automatic test_stray_answers(); /*verilator no_inline_task*/
    int    probes  [4] = '{0, 1, 47, RQE_ENTRIES - 1};
    addr_t addrs   [2];
    int    entries [2];
    addr_t addr;
    int    entry;
    int    pulses;
    int    answered;
    int    acks;
    int    strays;

    // Nothing open: write acknowledges and read data to idle entries
    pulses   = done_pulses;
    answered = answered_packets;
    acks     = home_acks;
    strays   = 0;
    foreach (probes[i]) begin
      stray_write_ack(probes[i]);
      stray_read(probes[i], line_pattern(addr_t'(probes[i])));
      strays += 2;
    end
    wait_strays(strays);
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      check(u_dut.state[e] == RQE_FREE, $sformatf("idle entry %0d left free", e));
    end
    check(idle && (done_pulses == pulses) && (answered_packets == answered)
          && (home_acks == acks) && (writes_seen == 0) && !write_data_valid && !mesh_req_valid,
          "stray answers to idle entries acted on");

    // Reads waiting at the home take no write acknowledge
    hold_reads  = 1'b1;
    hold_inject = 1'b1;
    foreach (addrs[i]) begin
      addrs[i] = make_addr(1'b1, 40 + i);
      setup_line(addrs[i], 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
      send_request(addrs[i], 1'b0);
    end
    foreach (addrs[i]) begin
      wait_read(addrs[i], entries[i]);
      if (entries[i] < 0) return;
      wait_state(entries[i], RQE_READ_WAIT);
      stray_write_ack(entries[i]);
      strays++;
    end
    wait_strays(strays);
    foreach (entries[i]) begin
      check(u_dut.state[entries[i]] == RQE_READ_WAIT, $sformatf(
            "entry %0d waiting for its read took a write acknowledge", entries[i]));
    end

    // Both lines in the buffer, one of them loaded into the held response:
    // neither line may change
    hold_reads = 1'b0;
    foreach (entries[i]) wait_state(entries[i], RQE_SEND_REQ);
    foreach (entries[i]) begin
      stray_read(entries[i], ~lines[addrs[i]].data);
      stray_write_ack(entries[i]);
      strays += 2;
    end
    wait_strays(strays);
    foreach (entries[i]) begin
      check(u_dut.state[entries[i]] == RQE_SEND_REQ && !u_dut.entry[entries[i]].poison,
            $sformatf("entry %0d sending its line took a stray answer", entries[i]));
    end
    hold_inject = 1'b0;
    wait_idle();
    foreach (addrs[i]) begin
      check(lines[addrs[i]].answers == 1, $sformatf(
            "read of line %h: %0d answers", addrs[i], lines[addrs[i]].answers));
    end

    // A cancelled read of a dirty line writes it home: no acknowledge before
    // the data has left, no read data while the acknowledge is awaited, and
    // a second acknowledge is dropped
    addr = make_addr(1'b1, 50);
    setup_line(addr, 1'b1, 6, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1);
    lines[addr].mem_dirty = 1'b1;
    hold_reads      = 1'b1;
    hold_write_data = 1'b1;
    hold_write_acks = 1'b1;
    send_request(addr, 1'b1);
    wait_read(addr, entry);
    if (entry < 0) return;
    cancel_q.push_back('{entry: RQE_IDX_W'(entry), addr: addr});
    repeat (10) @(posedge clk);
    hold_reads = 1'b0;
    wait_state(entry, RQE_WDATA_REQ);
    stray_write_ack(entry);
    strays++;
    wait_strays(strays);
    check(u_dut.state[entry] == RQE_WDATA_REQ, "entry took an acknowledge before its write data");
    hold_write_data = 1'b0;
    wait_state(entry, RQE_WACK_WAIT);
    stray_read(entry, ~lines[addr].data);
    strays++;
    wait_strays(strays);
    check(u_dut.state[entry] == RQE_WACK_WAIT, "entry waiting for its acknowledge took read data");
    hold_write_acks = 1'b0;
    while (write_ack_q.size() > 0) @(posedge clk);
    stray_write_ack(entry);
    strays++;
    wait_strays(strays);
    wait_idle();
    check(lines[addr].answers == 0 && writes_seen == 1, $sformatf(
          "cancelled dirty read: %0d answers, %0d writes", lines[addr].answers, writes_seen));
  endtask

  // Requests of a random test, which a plusarg can set
  function automatic int request_count(int standard); /*verilator no_inline_task*/
    int count;
    return $value$plusargs("requests=%d", count) ? count : standard;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    foreach (release_cycle[e]) release_cycle[e] = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "table";
    void'($urandom(seed));
    req_timeout   = 16'd300;
    ready_percent = 100;
    yield_percent = 100;
    delay_max     = 4;
    hold_reads    = 1'b0;
    hold_inject   = 1'b0;
    hold_write_data = 1'b0;
    hold_write_acks = 1'b0;
    hold_engine_answers = 1'b0;
    hold_intake   = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!(tc_ready && hf_ready)) @(posedge clk);
    repeat (5) @(posedge clk);

    case (test_name)
      "table": begin
        test_table();
      end
      "defer": begin
        test_defer();
      end
      "home_ops": begin
        test_home_ops();
      end
      "handover": begin
        test_handover();
      end
      "cancel": begin
        test_cancel();
      end
      "random": begin
        ready_percent = 85;
        delay_max     = 20;
        test_random(request_count(1000));
      end
      "throughput": begin
        test_throughput();
      end
      "forward": begin
        test_forward();
      end
      "yield": begin
        test_yield();
      end
      "rule3": begin
        test_rule3();
      end
      "failed_snoop": begin
        test_failed_snoop();
      end
      "snoop_dirty": begin
        test_snoop_dirty();
      end
      "stray_answers": begin
        test_stray_answers();
      end
      "set_wait": begin
        test_set_wait();
      end
      "set_wait_limit": begin
        test_set_wait_limit();
      end
      "forward_no_victim": begin
        test_forward_no_victim();
      end
      "forward_wake_in_flight": begin
        test_forward_wake_in_flight();
      end
      "action_busy": begin
        test_action_busy();
      end
      "late_activation": begin
        test_late_activation();
      end
      "persist_random": begin
        ready_percent = 85;
        yield_percent = 70;
        delay_max     = 20;
        test_persist_random(request_count(1000));
      end
      "persist_stall": begin
        ready_percent = 30;
        delay_max     = 60;
        test_persist_random(request_count(500));
      end
      "stall": begin
        ready_percent = 30;
        delay_max     = 60;
        test_random(request_count(500));
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    wait_idle();
    check_lines();
    check(idle, "engine idle at the end");
    $display("lines %0d requests %0d answers %0d done pulses %0d, %0d cycles", lines.size(),
             requests.size(), answered_packets, done_pulses, cycle);
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
