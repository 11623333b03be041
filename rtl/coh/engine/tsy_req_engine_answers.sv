// =============================================================================
// tsy_req_engine_answers.sv : tag-array, home and snoop answers to entries
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_answers
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_req_engine_pkg::*;
#(
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    // Home filter sets that forwarding entries wait on, and whether one
    // holds the entry of the home filter answer now applied
    input  logic                                  set_room_i,
    input  logic                                  set_answer_held_i,
    output logic              [    RQE_IDX_W-1:0] hf_answer_index_o,
    input  tsy_rqe_set_wait_t [RQE_SET_WAITS-1:0] waited_i,

    // Entry ports of the tag arrays
    input  logic        tc_rsp_valid_i,
    output logic        tc_rsp_ready_o,
    input  tsy_tc_rsp_t tc_rsp_i,
    input  logic        forward_rsp_valid_i,
    output logic        forward_rsp_ready_o,
    input  tsy_tc_rsp_t forward_rsp_i,
    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

    // Intake port of the home filter, acquires of new local entries
    input  logic        acquire_rsp_valid_i,
    output logic        acquire_rsp_ready_o,
    input  tsy_hf_rsp_t acquire_rsp_i,

    // Read data of the local home and merged snoop answers
    input  logic               read_data_valid_i,
    output logic               read_data_ready_o,
    input  tsy_mesh_erdat_t    read_data_i,
    input  logic               snoop_done_valid_i,
    output logic               snoop_done_ready_o,
    input  tsy_mesh_snp_done_t snoop_done_i,

    output tsy_rqe_answer_t  tc_answer_o,
    output tsy_rqe_answer_t  forward_answer_o,
    output tsy_rqe_answer_t  hf_answer_o,
    output tsy_rqe_answer_t  acquire_answer_o,
    output tsy_rqe_snooped_t snooped_o,
    output tsy_rqe_read_t    read_o,

    // Line buffer write
    output logic                 buffer_write_o,
    output logic [RQE_IDX_W-1:0] buffer_index_o,
    output logic [   LINE_W-1:0] buffer_data_o
);

  localparam int unsigned HF_BANK_W = tag_bank_w(HF_BANKS);
  localparam int unsigned HF_SET_W = tag_set_w(HF_LINES_INST, HF_WAYS, HF_BANKS);

  // A transient request blocked by the persistent table check takes nothing
  // and does not wait for a busy way
  function automatic tsy_rqe_decision_t local_decide(tsy_tag_status_e status, tsy_agent_t agent,
                                                     tsy_hf_fields_t fields, logic write,
                                                     logic cancelled, logic blocked);
    return unless_blocked(hf_decide(status, agent, fields, write, cancelled || blocked), blocked);
  endfunction

  // ===========================================================================
  // Token cache answers of transient and forwarding entries
  // ===========================================================================

  tsy_req_engine_tc_answer #(
      .FORWARD(1'b0)
  ) u_tc_answer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run_i),
      .state_i    (state_i),
      .entry_i    (entry_i),
      .rsp_valid_i(tc_rsp_valid_i),
      .rsp_ready_o(tc_rsp_ready_o),
      .rsp_i      (tc_rsp_i),
      .answer_o   (tc_answer_o)
  );

  tsy_req_engine_tc_answer #(
      .FORWARD(1'b1)
  ) u_forward_answer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run_i),
      .state_i    (state_i),
      .entry_i    (entry_i),
      .rsp_valid_i(forward_rsp_valid_i),
      .rsp_ready_o(forward_rsp_ready_o),
      .rsp_i      (forward_rsp_i),
      .answer_o   (forward_answer_o)
  );

  // ===========================================================================
  // Home filter answers
  // ===========================================================================

  logic        hf_rsp_valid_q;
  tsy_hf_rsp_t hf_rsp_q;

  assign hf_rsp_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hf_rsp_valid_q <= 1'b0;
    end else begin
      hf_rsp_valid_q <= hf_rsp_valid_i && run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hf_rsp_valid_i) begin
      hf_rsp_q <= hf_rsp_i;
    end
  end

  logic              [RQE_IDX_W-1:0] hf_index;
  logic              [RQE_IDX_W-1:0] hf_read;
  logic                              hf_quiet;
  tsy_rqe_decision_t                 hf_decision;

  assign hf_index = hf_rsp_q.id[RQE_IDX_W-1:0];
  assign hf_quiet = hf_rsp_q.id[RQE_QUIET_BIT];
  assign hf_read  = entry_held(hf_index);

  always_comb begin
    if (entry_i[hf_read].forward) begin
      hf_decision = hf_forward(
        hf_rsp_q.status,
        hf_rsp_q.agent,
        hf_rsp_q.fields,
        entry_i[hf_read].active,
        entry_i[hf_read].write
      );
    end else begin
      hf_decision = local_decide(
        hf_rsp_q.status,
        hf_rsp_q.agent,
        hf_rsp_q.fields,
        entry_i[hf_read].write,
        entry_i[hf_read].cancelled,
        entry_i[hf_read].blocked
      );
    end
  end

  // The fields found by the acquire are kept so that a cancel can restore
  // them. A quiet release was not waited for, and its entry may already
  // serve another request.
  tsy_rqe_answer_t hf_answer_d;
  tsy_rqe_answer_t hf_answer_q;
  logic            hf_answer_valid_q;

  always_comb begin
    hf_answer_d       = '0;
    hf_answer_d.valid = hf_rsp_valid_q && !hf_quiet;
    hf_answer_d.index = hf_index;
    unique case (state_i[hf_read])
      RQE_ACQ_WAIT: begin
        hf_answer_d                = decided_answer(hf_answer_d.valid, hf_index, hf_decision);
        hf_answer_d.restore_tokens = hf_rsp_q.fields.tokens;
        hf_answer_d.restore_owner  = hf_rsp_q.fields.owner;
        hf_answer_d.no_victim      = (hf_rsp_q.status == TRS_SET_BUSY);
      end
      RQE_REL_WAIT: begin
        hf_answer_d.next = RQE_DONE_REQ;
      end
      default: begin
        hf_answer_d.valid = 1'b0;
      end
    endcase
  end

  // Applied a cycle after the decision, because the entry selects, the
  // decision and the set wait claim are too deep for one cycle. The entry
  // keeps waiting until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hf_answer_valid_q <= 1'b0;
    end else begin
      hf_answer_valid_q <= hf_answer_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hf_answer_d.valid) begin
      hf_answer_q <= hf_answer_d;
    end
  end

  assign hf_answer_index_o = hf_answer_q.index;

  // With four entries already waiting the entry is freed, and the
  // persistent table's next re-send of the action tries again. The set waits
  // are looked at as the answer is applied.
  always_comb begin
    hf_answer_o       = hf_answer_q;
    hf_answer_o.valid = hf_answer_valid_q;
    if ((hf_answer_q.next == RQE_SET_WAIT) && !set_room_i && !set_answer_held_i) begin
      hf_answer_o.next = RQE_FREE;
    end
  end

  // ===========================================================================
  // Acquire answers of new local entries
  // ===========================================================================

  logic        acquire_rsp_valid_q;
  tsy_hf_rsp_t acquire_rsp_q;

  assign acquire_rsp_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_rsp_valid_q <= 1'b0;
    end else begin
      acquire_rsp_valid_q <= acquire_rsp_valid_i && run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acquire_rsp_valid_i) begin
      acquire_rsp_q <= acquire_rsp_i;
    end
  end

  logic              [ RQE_IDX_W-1:0] acquire_index;
  logic              [ RQE_IDX_W-1:0] acquire_read;
  tsy_rqe_decision_t                  acquire_decision;
  logic              [TAG_BANK_W-1:0] acquire_bank;
  logic              [ TAG_SET_W-1:0] acquire_set;
  logic                               acquire_waited;

  assign acquire_index = acquire_rsp_q.id[RQE_IDX_W-1:0];
  assign acquire_read  = entry_held(acquire_index);
  assign acquire_bank  = TAG_BANK_W'(tag_bank(acquire_rsp_q.addr, HF_BANK_W, HF_SET_W));
  assign acquire_set   = TAG_SET_W'(acquire_rsp_q.addr[HF_BANK_W+:HF_SET_W]);

  // A way newly allocated in a set that a forwarding entry waits on is
  // released at once, so that the freed way goes to the persistent request
  always_comb begin
    acquire_waited = 1'b0;
    for (int s = 0; s < RQE_SET_WAITS; s++) begin
      if (waited_i[s].valid && (waited_i[s].bank == acquire_bank)
          && (waited_i[s].set == acquire_set)) begin
        acquire_waited = 1'b1;
      end
    end
    acquire_waited = acquire_waited && (acquire_rsp_q.status == TRS_ALLOCATED);
  end

  assign acquire_decision = local_decide(
      acquire_rsp_q.status,
      acquire_rsp_q.agent,
      acquire_rsp_q.fields,
      entry_i[acquire_read].write,
      entry_i[acquire_read].cancelled,
      entry_i[acquire_read].blocked || acquire_waited
  );

  always_comb begin
    acquire_answer_o = decided_answer(acquire_rsp_valid_q, acquire_index, acquire_decision);
    acquire_answer_o.restore_tokens = acquire_rsp_q.fields.tokens;
    acquire_answer_o.restore_owner  = acquire_rsp_q.fields.owner;
  end

  // ===========================================================================
  // Line buffer writes: read data and snoop data, one a cycle
  // ===========================================================================

  logic [1:0] sink_request;
  logic [1:0] sink_grant;
  logic       sink_index;
  logic       sink_valid;
  logic       read_open;

  assign sink_request = {snoop_done_valid_i && run_i, read_data_valid_i && run_i};

  tsy_rr_arb #(
      .N(2)
  ) u_sink_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sink_request),
      .advance_i  (1'b1),
      .gnt_o      (sink_grant),
      .gnt_idx_o  (sink_index),
      .gnt_valid_o(sink_valid)
  );

  assign read_data_ready_o  = sink_grant[0];
  assign snoop_done_ready_o = sink_grant[1];

  // Read data for an entry that does not wait for it is taken and dropped,
  // because the line buffer of that entry may hold a line still to be sent.
  // The read and snoop answers reach the entries a cycle after the line is
  // written, so the mesh interface's queues end at a register, and an entry
  // whose answer is on its way no longer waits.
  tsy_rqe_read_t    read_d;
  tsy_rqe_read_t    read_q;
  logic             read_valid_q;
  tsy_rqe_snooped_t snooped_d;
  tsy_rqe_snooped_t snooped_q;
  logic             snooped_valid_q;

  assign read_open = (32'(read_data_i.entry) < RQE_ENTRIES)
                     && (state_i[entry_held(read_data_i.entry)] == RQE_READ_WAIT)
                     && !(read_valid_q && (read_q.index == read_data_i.entry));

  assign buffer_write_o     = sink_valid && (sink_index || read_open);
  assign buffer_index_o     = sink_index ? snoop_done_i.id[RQE_IDX_W-1:0] : read_data_i.entry;
  assign buffer_data_o      = sink_index ? snoop_done_i.data : read_data_i.data;

  always_comb begin
    read_d        = '0;
    read_d.valid  = sink_grant[0] && read_open;
    read_d.index  = read_data_i.entry;
    read_d.dirty  = read_data_i.dirty;
    read_d.poison = read_data_i.poison;
  end

  // ===========================================================================
  // Snoop answers
  // ===========================================================================

  logic           [   RQE_IDX_W-1:0] snoop_index;
  logic           [   RQE_IDX_W-1:0] snoop_read;
  tsy_rqe_plan_t                     snoop_plan;
  tsy_tc_fields_t                    snoop_fields;
  logic           [NUM_CLUSTERS-1:0] snoop_targeted;
  logic           [NUM_CLUSTERS-1:0] snoop_invalidated;
  tsy_mstate_e                       responsible_state;
  logic                              responsible_kept;

  assign snoop_index = snoop_done_i.id[RQE_IDX_W-1:0];
  assign snoop_read = entry_held(snoop_index);
  assign snoop_plan = entry_i[snoop_read].plan;
  assign snoop_fields = entry_i[snoop_read].keep;
  assign snoop_targeted = snoop_targets(
      snoop_fields.presence,
      snoop_fields.responsible,
      snoop_fields.resp_valid,
      snoop_plan.unique_access
  );

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    assign snoop_invalidated[c] = snoop_targeted[c] && (snoop_done_i.states[c] == MST_I);
  end

  assign responsible_state = snoop_done_i.states[snoop_fields.responsible];
  assign responsible_kept  = !snoop_targeted[snoop_fields.responsible]
                             || (responsible_state == MST_SO) || (responsible_state == MST_UC)
                             || (responsible_state == MST_UD);

  // Data that was needed and did not come means the responsible copy was
  // being written back. The request is dropped, and the copy stays on record
  // as responsible, because its write-back must still find it to take the
  // owner token and the data home.
  always_comb begin
    tsy_tc_fields_t keep;
    keep              = snoop_fields;
    keep.presence     = snoop_fields.presence & ~snoop_invalidated;
    keep.resp_valid   = snoop_fields.resp_valid && responsible_kept;

    snooped_d         = '0;
    snooped_d.valid   = sink_grant[1];
    snooped_d.index   = snoop_index;
    snooped_d.success = !snoop_plan.with_data || snoop_done_i.has_data;
    snooped_d.dirty   = snoop_fields.dirty || snoop_done_i.dirty;
    snooped_d.poison  = snoop_done_i.poison;
    // A copy left in MST_SO hands its dirty flag over with the data, so the
    // flag stays here with the owner token
    if (snooped_d.success) begin
      keep.tokens = snoop_fields.tokens - snoop_plan.tokens;
      keep.owner  = snoop_fields.owner && !snoop_plan.owner;
      keep.dirty  = snooped_d.dirty && keep.owner;
    end else begin
      keep.presence[snoop_fields.responsible] = snoop_fields.presence[snoop_fields.responsible];
      keep.resp_valid                         = snoop_fields.resp_valid;
    end
    snooped_d.keep = keep;
  end

  // ===========================================================================
  // Answer registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      snooped_valid_q <= 1'b0;
    end else begin
      read_valid_q    <= read_d.valid;
      snooped_valid_q <= snooped_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_d.valid) begin
      read_q <= read_d;
    end
    if (snooped_d.valid) begin
      snooped_q <= snooped_d;
    end
  end

  always_comb begin
    read_o          = read_q;
    read_o.valid    = read_valid_q;
    snooped_o       = snooped_q;
    snooped_o.valid = snooped_valid_q;
  end

  // ===========================================================================
  // Checks and unused fields
  // ===========================================================================

  logic unused_answer_fields;

  assign unused_answer_fields = ^{
    hf_rsp_q.addr,
    hf_rsp_q.way,
    hf_rsp_q.state,
    acquire_rsp_q.id[TAG_ID_W-1:RQE_IDX_W],
    acquire_rsp_q.way,
    acquire_rsp_q.state,
    read_data_i.state,
    snoop_plan.invalidate,
    snoop_done_i.id[AGENT_IDX_W-1:RQE_IDX_W],
    snoop_done_i.addr
  };

  `TSY_ASSERT_IF(a_hf_write_bound,
                 hf_rsp_valid_q && (hf_quiet || (state_i[hf_index] != RQE_ACQ_WAIT)),
                 (hf_rsp_q.status == TRS_OK) || (hf_rsp_q.status == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_acquire_waiting, acquire_rsp_valid_q, state_i[acquire_index] == RQE_ACQ_WAIT,
                 clk_i, rst_ni)
  // A full set answers with the victim's line
  logic acquire_line_ok;
  assign acquire_line_ok = (acquire_rsp_q.status == TRS_SET_FULL)
                           || (acquire_rsp_q.addr == entry_i[acquire_read].addr);

  `TSY_ASSERT_IF(a_acquire_line, acquire_rsp_valid_q,
                 entry_i[acquire_index].local_line && acquire_line_ok, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_line, snoop_done_valid_i, snoop_done_i.addr == entry_i[snoop_index].addr,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_done_known, snoop_done_valid_i, !$isunknown(snoop_done_i.id), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_read_data_known, read_data_valid_i, !$isunknown(read_data_i.entry), clk_i,
                 rst_ni)

endmodule
