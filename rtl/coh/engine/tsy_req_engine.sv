// =============================================================================
// tsy_req_engine.sv : incoming request engine, request proxy
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_req_engine_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES,
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,
    input logic [    TIMEOUT_W-1:0] req_timeout_i,

    // Incoming requests, two sinks per lane, header only
    input  logic     [NUM_LANES-1:0][LANE_SINKS-1:0] req_valid_i,
    output logic     [NUM_LANES-1:0][LANE_SINKS-1:0] req_ready_o,
    input  tsy_hdr_t [NUM_LANES-1:0][LANE_SINKS-1:0] req_i,

    // Token cache intake lookups, one stream per bank
    output logic        [TC_BANKS-1:0] tc_ik_req_valid_o,
    input  logic        [TC_BANKS-1:0] tc_ik_req_ready_i,
    output tsy_tc_req_t [TC_BANKS-1:0] tc_ik_req_o,
    input  logic        [TC_BANKS-1:0] tc_ik_rsp_valid_i,
    output logic        [TC_BANKS-1:0] tc_ik_rsp_ready_o,
    input  tsy_tc_rsp_t [TC_BANKS-1:0] tc_ik_rsp_i,

    // Home filter intake acquires, one stream per bank
    output logic        [HF_BANKS-1:0] hf_ik_req_valid_o,
    input  logic        [HF_BANKS-1:0] hf_ik_req_ready_i,
    output tsy_hf_req_t [HF_BANKS-1:0] hf_ik_req_o,
    input  logic        [HF_BANKS-1:0] hf_ik_rsp_valid_i,
    output logic        [HF_BANKS-1:0] hf_ik_rsp_ready_o,
    input  tsy_hf_rsp_t [HF_BANKS-1:0] hf_ik_rsp_i,

    // Token cache ports: entries, forwarding
    output logic        [RQE_TC_PORTS-1:0] tc_req_valid_o,
    input  logic        [RQE_TC_PORTS-1:0] tc_req_ready_i,
    output tsy_tc_req_t [RQE_TC_PORTS-1:0] tc_req_o,
    input  logic        [RQE_TC_PORTS-1:0] tc_rsp_valid_i,
    output logic        [RQE_TC_PORTS-1:0] tc_rsp_ready_o,
    input  tsy_tc_rsp_t [RQE_TC_PORTS-1:0] tc_rsp_i,

    // Home filter port of the entries
    output logic        [RQE_HF_PORTS-1:0] hf_req_valid_o,
    input  logic        [RQE_HF_PORTS-1:0] hf_req_ready_i,
    output tsy_hf_req_t [RQE_HF_PORTS-1:0] hf_req_o,
    input  logic        [RQE_HF_PORTS-1:0] hf_rsp_valid_i,
    output logic        [RQE_HF_PORTS-1:0] hf_rsp_ready_o,
    input  tsy_hf_rsp_t [RQE_HF_PORTS-1:0] hf_rsp_i,

    // Ways freed by the home filter banks
    input tsy_tag_freed_t [HF_BANKS-1:0] hf_freed_i,

    // Mesh interface streams
    output logic           mesh_req_valid_o,
    input  logic           mesh_req_ready_i,
    output tsy_mesh_ereq_t mesh_req_o,

    input  logic            read_data_valid_i,
    output logic            read_data_ready_o,
    input  tsy_mesh_erdat_t read_data_i,

    input  logic                 write_ack_valid_i,
    output logic                 write_ack_ready_o,
    input  logic [RQE_IDX_W-1:0] write_ack_i,

    output logic                 ack_valid_o,
    input  logic                 ack_ready_i,
    output logic [RQE_IDX_W-1:0] ack_o,

    output logic            write_data_valid_o,
    input  logic            write_data_ready_i,
    output tsy_mesh_ewdat_t write_data_o,

    output logic              snoop_valid_o,
    input  logic              snoop_ready_i,
    output tsy_mesh_snp_req_t snoop_o,

    input  logic               snoop_done_valid_i,
    output logic               snoop_done_ready_o,
    input  tsy_mesh_snp_done_t snoop_done_i,

    // Router injection of responses
    output logic     inject_rsp_valid_o,
    input  logic     inject_rsp_ready_i,
    output tsy_pkt_t inject_rsp_o,

    // Tracker
    input  logic            cancel_valid_i,
    output logic            cancel_ready_o,
    input  tsy_rqe_cancel_t cancel_i,

    input logic [1:0]                tracker_done_valid_i,
    input logic [1:0][TRK_IDX_W-1:0] tracker_done_entry_i,

    output logic                 done_valid_o,
    output logic [RQE_IDX_W-1:0] done_entry_o,

    // Persistent table forwarding actions
    input  logic               action_valid_i,
    output logic               action_ready_o,
    input  tsy_ptable_action_t action_i,

    // Kicks of token arrival and the tracker
    input  logic               kick_valid_i,
    output logic               kick_ready_o,
    input  tsy_ptable_action_t kick_i,

    // Persistent table lookups, one per request sink
    output logic [RQE_SOURCES-1:0]                  lookup_valid_o,
    output logic [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic [RQE_SOURCES-1:0]                  lookup_result_valid_i,
    input  logic [RQE_SOURCES-1:0]                  lookup_active_i,
    input  logic [RQE_SOURCES-1:0][   SOCKET_W-1:0] lookup_socket_i,
    input  logic [RQE_SOURCES-1:0][    PSLOT_W-1:0] lookup_slot_i,
    input  logic [RQE_SOURCES-1:0]                  lookup_write_i,

    // Tracker entries asked to give their line back
    output logic           yield_valid_o,
    input  logic           yield_ready_i,
    output tsy_trk_yield_t yield_o,

    output logic idle_o
);

  // Ports stay closed until the first edge after reset
  logic                                  run_q;
  tsy_rqe_set_wait_t [RQE_SET_WAITS-1:0] set_waited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic                             alloc_valid;
  logic                             alloc_free;
  logic                             local_alloc_valid;
  logic                             local_free;
  logic           [  RQE_IDX_W-1:0] local_index;
  tsy_rqe_alloc_t                   local_alloc;
  tsy_rqe_alloc_t                   alloc;
  tsy_rqe_check_t [RQE_SOURCES-1:0] check;
  logic                             intake_idle;
  logic           [  RQE_SEQ_W-1:0] seq;
  logic           [  RQE_SEQ_W-1:0] alloc_seq;
  logic           [  RQE_SEQ_W-1:0] local_seq;
  logic                             acquire_rsp_valid;
  logic                             acquire_rsp_ready;
  tsy_hf_rsp_t                      acquire_rsp;

  tsy_req_engine_intake #(
      .TC_LINES_INST(TC_LINES_INST),
      .HF_LINES_INST(HF_LINES_INST)
  ) u_intake (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .run_i                (run_q),
      .socket_id_i          (socket_id_i),
      .home_lsb_i           (home_lsb_i),
      .req_valid_i          (req_valid_i),
      .req_ready_o          (req_ready_o),
      .req_i                (req_i),
      .tc_ik_req_valid_o    (tc_ik_req_valid_o),
      .tc_ik_req_ready_i    (tc_ik_req_ready_i),
      .tc_ik_req_o          (tc_ik_req_o),
      .tc_ik_rsp_valid_i    (tc_ik_rsp_valid_i),
      .tc_ik_rsp_ready_o    (tc_ik_rsp_ready_o),
      .tc_ik_rsp_i          (tc_ik_rsp_i),
      .hf_ik_req_valid_o    (hf_ik_req_valid_o),
      .hf_ik_req_ready_i    (hf_ik_req_ready_i),
      .hf_ik_req_o          (hf_ik_req_o),
      .hf_ik_rsp_valid_i    (hf_ik_rsp_valid_i),
      .hf_ik_rsp_ready_o    (hf_ik_rsp_ready_o),
      .hf_ik_rsp_i          (hf_ik_rsp_i),
      .acquire_rsp_valid_o  (acquire_rsp_valid),
      .acquire_rsp_ready_i  (acquire_rsp_ready),
      .acquire_rsp_o        (acquire_rsp),
      .alloc_valid_o        (alloc_valid),
      .alloc_free_i         (alloc_free),
      .alloc_o              (alloc),
      .local_alloc_valid_o  (local_alloc_valid),
      .local_free_i         (local_free),
      .local_index_i        (local_index),
      .local_alloc_o        (local_alloc),
      .waited_i             (set_waited),
      .seq_i                (seq),
      .alloc_seq_o          (alloc_seq),
      .local_seq_o          (local_seq),
      .lookup_valid_o       (lookup_valid_o),
      .lookup_addr_o        (lookup_addr_o),
      .lookup_result_valid_i(lookup_result_valid_i),
      .lookup_active_i      (lookup_active_i),
      .check_o              (check),
      .idle_o               (intake_idle)
  );

  // ===========================================================================
  // Entries
  // ===========================================================================

  tsy_rqe_state_e   [RQE_ENTRIES-1:0] state;
  tsy_rqe_entry_t   [RQE_ENTRIES-1:0] entry;
  logic             [RQE_ENTRIES-1:0] tc_taken;
  logic             [RQE_ENTRIES-1:0] hf_taken;
  logic             [RQE_ENTRIES-1:0] mesh_req_taken;
  logic             [RQE_ENTRIES-1:0] ack_taken;
  logic             [RQE_ENTRIES-1:0] snoop_taken;
  logic             [RQE_ENTRIES-1:0] data_taken;
  logic             [RQE_ENTRIES-1:0] done_taken;
  logic             [RQE_ENTRIES-1:0] forward_taken;
  logic             [RQE_ENTRIES-1:0] yield_taken;
  tsy_rqe_answer_t                    tc_answer;
  tsy_rqe_answer_t                    forward_answer;
  tsy_rqe_answer_t                    hf_answer;
  logic                               hf_agent_done;
  tsy_rqe_answer_t                    acquire_answer;
  tsy_rqe_snooped_t                   snooped;
  tsy_rqe_read_t                      read_event;
  logic                               entries_idle;
  logic                               forward_alloc_valid;
  logic                               forward_free;
  tsy_rqe_alloc_t                     forward_alloc;
  logic                               merge_valid;
  logic             [  RQE_IDX_W-1:0] merge_index;
  tsy_rqe_target_t                    merge_target;
  logic                               persist_valid;
  logic                               update_valid;
  logic             [LINE_ADDR_W-1:0] persist_addr;
  tsy_rqe_target_t                    update_target;
  logic             [RQE_ENTRIES-1:0] data_held;
  logic                               write_ack_take;
  logic             [  RQE_IDX_W-1:0] write_ack_index;
  logic                               cancel_apply;
  logic             [  RQE_IDX_W-1:0] cancel_entry;
  logic             [  RQE_IDX_W-1:0] alloc_index;
  tsy_rqe_born_t    [   RQE_BORN-1:0] born;
  tsy_rqe_check_t   [   RQE_BORN-1:0] late;
  logic                               forward_idle;

  logic             [RQE_ENTRIES-1:0] set_wake;
  logic                               set_room;
  logic                               set_answer_held;
  logic             [  RQE_IDX_W-1:0] hf_answer_index;
  logic                               set_backstop;
  logic                               poll;
  logic                               defer_poll;

  tsy_req_engine_entries u_entries (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .req_timeout_i        (req_timeout_i),
      .set_wake_i           (set_wake),
      .alloc_valid_i        (alloc_valid),
      .alloc_free_o         (alloc_free),
      .alloc_index_o        (alloc_index),
      .local_alloc_valid_i  (local_alloc_valid),
      .local_free_o         (local_free),
      .local_index_o        (local_index),
      .local_alloc_i        (local_alloc),
      .alloc_i              (alloc),
      .forward_alloc_valid_i(forward_alloc_valid),
      .forward_free_o       (forward_free),
      .forward_alloc_i      (forward_alloc),
      .merge_valid_i        (merge_valid),
      .merge_index_i        (merge_index),
      .merge_target_i       (merge_target),
      .persist_valid_i      (persist_valid),
      .update_valid_i       (update_valid),
      .persist_addr_i       (persist_addr),
      .update_target_i      (update_target),
      .check_i              (check),
      .late_i               (late),
      .tc_taken_i           (tc_taken | forward_taken),
      .hf_taken_i           (hf_taken),
      .mesh_req_taken_i     (mesh_req_taken),
      .ack_taken_i          (ack_taken),
      .snoop_taken_i        (snoop_taken),
      .data_taken_i         (data_taken),
      .done_taken_i         (done_taken),
      .yield_taken_i        (yield_taken),
      .tc_answer_i          (tc_answer),
      .forward_answer_i     (forward_answer),
      .hf_answer_i          (hf_answer),
      .hf_agent_done_i      (hf_agent_done),
      .acquire_answer_i     (acquire_answer),
      .snooped_i            (snooped),
      .read_i               (read_event),
      .write_ack_valid_i    (write_ack_take),
      .write_ack_index_i    (write_ack_index),
      .cancel_valid_i       (cancel_apply),
      .cancel_index_i       (cancel_entry),
      .tracker_done_valid_i (tracker_done_valid_i),
      .tracker_done_entry_i (tracker_done_entry_i),
      .engine_done_valid_i  (done_valid_o),
      .engine_done_entry_i  (done_entry_o),
      .data_held_i          (data_held),
      .state_o              (state),
      .entry_o              (entry),
      .idle_o               (entries_idle),
      .poll_o               (poll),
      .defer_poll_o         (defer_poll)
  );

  assign idle_o = entries_idle && intake_idle && forward_idle;

  // New transient entries, checked for activations that passed them
  assign born[0].valid = alloc_valid;
  assign born[0].index = alloc_index;
  assign born[0].addr = alloc.addr;
  assign born[0].seq = alloc_seq;
  assign born[1].valid = local_alloc_valid;
  assign born[1].index = local_index;
  assign born[1].addr = local_alloc.addr;
  assign born[1].seq = local_seq;

  // ===========================================================================
  // Forwarding entries waiting on full home filter sets
  // ===========================================================================

  // Home filter port operations that the waits watch
  logic                 hf_valid;
  logic [RQE_IDX_W-1:0] hf_index;
  logic [RQE_IDX_W-1:0] hf_read;
  logic                 hf_issue;
  logic                 hf_release;

  assign hf_read = entry_held(hf_index);

  assign hf_issue = hf_req_valid_o[RQE_HF_ENGINE] && hf_req_ready_i[RQE_HF_ENGINE]
                    && (state[hf_read] == RQE_ACQ_REQ) && entry[hf_read].forward;
  assign hf_release = hf_req_valid_o[RQE_HF_ENGINE] && hf_req_ready_i[RQE_HF_ENGINE]
                      && (state[hf_read] == RQE_REL_REQ);

  tsy_req_engine_set_wait #(
      .HF_LINES_INST(HF_LINES_INST)
  ) u_set_wait (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state),
      .entry_i        (entry),
      .hf_answer_i    (hf_answer),
      .freed_i        (hf_freed_i),
      .issue_valid_i  (hf_issue),
      .issue_index_i  (hf_index),
      .issue_addr_i   (hf_req_o[RQE_HF_ENGINE].addr),
      .release_valid_i(hf_release),
      .release_addr_i (hf_req_o[RQE_HF_ENGINE].addr),
      .home_done_i    (tracker_done_valid_i[1]),
      .poll_i         (poll),
      .room_o         (set_room),
      .answer_index_i (hf_answer_index),
      .answer_held_o  (set_answer_held),
      .wake_o         (set_wake),
      .waited_o       (set_waited),
      .backstop_o     (set_backstop)
  );

  // Pulses when a backstop timer wakes an entry: a poll that finds a
  // deferred entry, or a set wait that saw no freed way for four polls
  logic poll_fire;

  assign poll_fire = defer_poll || set_backstop;

  // Read by the throughput report only
  logic unused_poll_fire;

  assign unused_poll_fire = poll_fire;

  // Only the data stage reads along with its pick, and only its pick's
  // one-hot hold is read
  logic [1:0]                  unused_load;
  logic [1:0][  RQE_IDX_W-1:0] unused_load_index;
  logic [1:0][RQE_ENTRIES-1:0] unused_held;
  logic                        unused_loads;

  assign unused_loads = ^{unused_load, unused_load_index, unused_held};

  // Requests of every entry, one vector per stream
  logic [RQE_ENTRIES-1:0] tc_request;
  logic [RQE_ENTRIES-1:0] hf_request;
  logic [RQE_ENTRIES-1:0] mesh_req_request;
  logic [RQE_ENTRIES-1:0] ack_request;
  logic [RQE_ENTRIES-1:0] snoop_request;
  logic [RQE_ENTRIES-1:0] data_request;
  logic [RQE_ENTRIES-1:0] done_request;

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_request
    logic tag_op;

    assign tag_op = (state[e] == RQE_ACQ_REQ) || (state[e] == RQE_REL_REQ);
    assign tc_request[e] = tag_op && !entry[e].local_line && !entry[e].forward;
    assign hf_request[e] = tag_op && entry[e].local_line;
    assign mesh_req_request[e] = (state[e] == RQE_READ_REQ) || (state[e] == RQE_WLINE_REQ);
    assign ack_request[e] = (state[e] == RQE_ACK_REQ);
    assign snoop_request[e] = (state[e] == RQE_SNOOP_REQ);
    assign data_request[e]     = ((state[e] == RQE_SEND_REQ) && !entry[e].cancelled)
                                 || (state[e] == RQE_WDATA_REQ);
    assign done_request[e] = (state[e] == RQE_DONE_REQ);
  end

  // ===========================================================================
  // Token cache port of the entries
  // ===========================================================================

  logic                 tc_valid;
  logic [RQE_IDX_W-1:0] tc_index;
  logic [RQE_IDX_W-1:0] tc_read;

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_tc_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (tc_request),
      .valid_o     (tc_valid),
      .ready_i     (tc_req_ready_i[RQE_TC_ENGINE]),
      .index_o     (tc_index),
      .held_o      (unused_held[0]),
      .load_o      (unused_load[0]),
      .load_index_o(unused_load_index[0]),
      .taken_o     (tc_taken)
  );

  assign tc_req_valid_o[RQE_TC_ENGINE] = tc_valid;
  assign tc_read = entry_held(tc_index);

  always_comb begin
    tc_req_o[RQE_TC_ENGINE] = '0;
    tc_req_o[RQE_TC_ENGINE].op = (state[tc_read] == RQE_ACQ_REQ) ? TOP_ACQUIRE : TOP_RELEASE;
    tc_req_o[RQE_TC_ENGINE].addr = tc_valid ? entry[tc_read].addr : '0;
    tc_req_o[RQE_TC_ENGINE].id = TAG_ID_W'(tc_index);
    tc_req_o[RQE_TC_ENGINE].agent.kind = AGK_ENGINE;
    tc_req_o[RQE_TC_ENGINE].agent.index = AGENT_IDX_W'(tc_index);
    if (state[tc_read] == RQE_REL_REQ) begin
      tc_req_o[RQE_TC_ENGINE].fields = entry[tc_read].keep;
    end
  end

  // ===========================================================================
  // Home filter port of the entries
  // ===========================================================================

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_hf_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (hf_request),
      .valid_o     (hf_valid),
      .ready_i     (hf_req_ready_i[RQE_HF_ENGINE]),
      .index_o     (hf_index),
      .held_o      (unused_held[1]),
      .load_o      (unused_load[1]),
      .load_index_o(unused_load_index[1]),
      .taken_o     (hf_taken)
  );

  assign hf_req_valid_o[RQE_HF_ENGINE] = hf_valid;

  // A cancelled entry gives back the tokens it took
  always_comb begin
    hf_req_o[RQE_HF_ENGINE]             = '0;
    hf_req_o[RQE_HF_ENGINE].addr        = hf_valid ? entry[hf_read].addr : '0;
    hf_req_o[RQE_HF_ENGINE].id          = TAG_ID_W'(hf_index);
    hf_req_o[RQE_HF_ENGINE].agent.kind  = AGK_ENGINE;
    hf_req_o[RQE_HF_ENGINE].agent.index = AGENT_IDX_W'(hf_index);
    unique case (state[hf_read])
      RQE_REL_REQ: begin
        hf_req_o[RQE_HF_ENGINE].op = TOP_RELEASE;
        hf_req_o[RQE_HF_ENGINE].id[RQE_QUIET_BIT] = !entry[hf_read].forward;
        hf_req_o[RQE_HF_ENGINE].fields.tokens        = entry[hf_read].cancelled
                                                       ? entry[hf_read].restore_tokens
                                                       : entry[hf_read].keep.tokens;
        hf_req_o[RQE_HF_ENGINE].fields.owner         = entry[hf_read].cancelled
                                                       ? entry[hf_read].restore_owner
                                                       : entry[hf_read].keep.owner;
        hf_req_o[RQE_HF_ENGINE].fields.write_pending = entry[hf_read].keep.dirty;
      end
      default: begin
        hf_req_o[RQE_HF_ENGINE].op = TOP_ACQUIRE;
      end
    endcase
  end

  // ===========================================================================
  // Mesh streams and done pulses
  // ===========================================================================

  tsy_req_engine_mesh u_mesh (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_i             (run_q),
      .state_i           (state),
      .entry_i           (entry),
      .mesh_req_request_i(mesh_req_request),
      .ack_request_i     (ack_request),
      .snoop_request_i   (snoop_request),
      .done_request_i    (done_request),
      .mesh_req_taken_o  (mesh_req_taken),
      .ack_taken_o       (ack_taken),
      .snoop_taken_o     (snoop_taken),
      .done_taken_o      (done_taken),
      .mesh_req_valid_o  (mesh_req_valid_o),
      .mesh_req_ready_i  (mesh_req_ready_i),
      .mesh_req_o        (mesh_req_o),
      .write_ack_valid_i (write_ack_valid_i),
      .write_ack_ready_o (write_ack_ready_o),
      .write_ack_i       (write_ack_i),
      .write_ack_take_o  (write_ack_take),
      .write_ack_index_o (write_ack_index),
      .ack_valid_o       (ack_valid_o),
      .ack_ready_i       (ack_ready_i),
      .ack_o             (ack_o),
      .snoop_valid_o     (snoop_valid_o),
      .snoop_ready_i     (snoop_ready_i),
      .snoop_o           (snoop_o),
      .done_valid_o      (done_valid_o),
      .done_entry_o      (done_entry_o)
  );

  // ===========================================================================
  // Answers to entries
  // ===========================================================================

  logic                 buffer_write;
  logic [RQE_IDX_W-1:0] buffer_write_index;
  logic [   LINE_W-1:0] buffer_write_data;

  tsy_req_engine_answers #(
      .HF_LINES_INST(HF_LINES_INST)
  ) u_answers (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (run_q),
      .state_i            (state),
      .entry_i            (entry),
      .set_room_i         (set_room),
      .set_answer_held_i  (set_answer_held),
      .hf_answer_index_o  (hf_answer_index),
      .waited_i           (set_waited),
      .tc_rsp_valid_i     (tc_rsp_valid_i[RQE_TC_ENGINE]),
      .tc_rsp_ready_o     (tc_rsp_ready_o[RQE_TC_ENGINE]),
      .tc_rsp_i           (tc_rsp_i[RQE_TC_ENGINE]),
      .forward_rsp_valid_i(tc_rsp_valid_i[RQE_TC_FORWARD]),
      .forward_rsp_ready_o(tc_rsp_ready_o[RQE_TC_FORWARD]),
      .forward_rsp_i      (tc_rsp_i[RQE_TC_FORWARD]),
      .hf_rsp_valid_i     (hf_rsp_valid_i[RQE_HF_ENGINE]),
      .hf_rsp_ready_o     (hf_rsp_ready_o[RQE_HF_ENGINE]),
      .hf_rsp_i           (hf_rsp_i[RQE_HF_ENGINE]),
      .acquire_rsp_valid_i(acquire_rsp_valid),
      .acquire_rsp_ready_o(acquire_rsp_ready),
      .acquire_rsp_i      (acquire_rsp),
      .read_data_valid_i  (read_data_valid_i),
      .read_data_ready_o  (read_data_ready_o),
      .read_data_i        (read_data_i),
      .snoop_done_valid_i (snoop_done_valid_i),
      .snoop_done_ready_o (snoop_done_ready_o),
      .snoop_done_i       (snoop_done_i),
      .tc_answer_o        (tc_answer),
      .forward_answer_o   (forward_answer),
      .hf_answer_o        (hf_answer),
      .acquire_answer_o   (acquire_answer),
      .snooped_o          (snooped),
      .read_o             (read_event),
      .buffer_write_o     (buffer_write),
      .buffer_index_o     (buffer_write_index),
      .buffer_data_o      (buffer_write_data)
  );

  // Done pulse of the agent that the applied home filter answer names
  always_comb begin
    hf_agent_done = 1'b0;
    if (hf_answer.wait_agent.kind == AGK_TRACKER) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (tracker_done_valid_i[lane]
            && (tracker_done_entry_i[lane] == TRK_IDX_W'(hf_answer.wait_agent.index))) begin
          hf_agent_done = 1'b1;
        end
      end
    end
    if ((hf_answer.wait_agent.kind == AGK_ENGINE) && done_valid_o
        && (done_entry_o == RQE_IDX_W'(hf_answer.wait_agent.index))) begin
      hf_agent_done = 1'b1;
    end
  end

  // ===========================================================================
  // Line buffer, data stage and cancels
  // ===========================================================================

  tsy_req_engine_data u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_i             (run_q),
      .socket_id_i       (socket_id_i),
      .state_i           (state),
      .entry_i           (entry),
      .data_request_i    (data_request),
      .data_taken_o      (data_taken),
      .data_held_o       (data_held),
      .buffer_write_i    (buffer_write),
      .buffer_index_i    (buffer_write_index),
      .buffer_data_i     (buffer_write_data),
      .inject_rsp_valid_o(inject_rsp_valid_o),
      .inject_rsp_ready_i(inject_rsp_ready_i),
      .inject_rsp_o      (inject_rsp_o),
      .write_data_valid_o(write_data_valid_o),
      .write_data_ready_i(write_data_ready_i),
      .write_data_o      (write_data_o),
      .cancel_valid_i    (cancel_valid_i),
      .cancel_ready_o    (cancel_ready_o),
      .cancel_i          (cancel_i),
      .cancel_apply_o    (cancel_apply),
      .cancel_entry_o    (cancel_entry)
  );

  // ===========================================================================
  // Forwarding to persistent requesters
  // ===========================================================================

  tsy_req_engine_forward u_forward (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_q),
      .socket_id_i    (socket_id_i),
      .home_lsb_i     (home_lsb_i),
      .state_i        (state),
      .entry_i        (entry),
      .action_valid_i (action_valid_i),
      .action_ready_o (action_ready_o),
      .action_i       (action_i),
      .kick_valid_i   (kick_valid_i),
      .kick_ready_o   (kick_ready_o),
      .kick_i         (kick_i),
      .alloc_valid_o  (forward_alloc_valid),
      .alloc_free_i   (forward_free),
      .alloc_o        (forward_alloc),
      .merge_valid_o  (merge_valid),
      .merge_index_o  (merge_index),
      .merge_target_o (merge_target),
      .persist_valid_o(persist_valid),
      .update_valid_o (update_valid),
      .persist_addr_o (persist_addr),
      .update_target_o(update_target),
      .seq_o          (seq),
      .born_i         (born),
      .late_o         (late),
      .tc_req_valid_o (tc_req_valid_o[RQE_TC_FORWARD]),
      .tc_req_ready_i (tc_req_ready_i[RQE_TC_FORWARD]),
      .tc_req_o       (tc_req_o[RQE_TC_FORWARD]),
      .tc_taken_o     (forward_taken),
      .yield_valid_o  (yield_valid_o),
      .yield_ready_i  (yield_ready_i),
      .yield_o        (yield_o),
      .yield_taken_o  (yield_taken),
      .idle_o         (forward_idle)
  );

  // Only the active flag of a lookup decides
  logic unused_lookup;

  assign unused_lookup = ^{lookup_socket_i, lookup_slot_i, lookup_write_i};

  // ===========================================================================
  // Checks
  // ===========================================================================


  // Streams hold their payload until taken
  `TSY_ASSERT_IF(a_tc_hold, tc_req_valid_o[RQE_TC_ENGINE] && !tc_req_ready_i[RQE_TC_ENGINE],
                 ##1 tc_req_valid_o[RQE_TC_ENGINE] && $stable(tc_req_o[RQE_TC_ENGINE]), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_hf_hold, hf_req_valid_o[RQE_HF_ENGINE] && !hf_req_ready_i[RQE_HF_ENGINE],
                 ##1 hf_req_valid_o[RQE_HF_ENGINE] && $stable(hf_req_o[RQE_HF_ENGINE]), clk_i,
                 rst_ni)

endmodule
