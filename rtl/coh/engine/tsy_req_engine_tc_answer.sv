// =============================================================================
// tsy_req_engine_tc_answer.sv : token cache answers applied to entries
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_tc_answer
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_req_engine_pkg::*;
#(
    parameter logic FORWARD = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    input  logic        rsp_valid_i,
    output logic        rsp_ready_o,
    input  tsy_tc_rsp_t rsp_i,

    output tsy_rqe_answer_t answer_o
);

  logic                              rsp_valid_q;
  tsy_tc_rsp_t                       rsp_q;
  logic              [RQE_IDX_W-1:0] index;
  logic              [RQE_IDX_W-1:0] read_index;
  logic                              active;
  logic                              write;
  logic                              blocked;
  logic                              leaving;
  tsy_tc_fields_t                    fields_usable;
  tsy_rqe_decision_t                 decision;

  // Registered, then applied
  assign rsp_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i && run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_q <= rsp_i;
    end
  end

  assign index      = rsp_q.id[RQE_IDX_W-1:0];
  assign read_index = entry_held(index);
  assign active     = entry_i[read_index].active;
  assign write      = entry_i[read_index].write;
  assign blocked    = entry_i[read_index].blocked;

  // A forwarding entry whose snoop found the responsible copy leaving does
  // not snoop that copy again. Its write-back takes the owner token home,
  // and the entry waits without a snoop until then.
  assign leaving = entry_i[read_index].leaving
                   && (rsp_q.fields.responsible == entry_i[read_index].leaving_cluster);

  always_comb begin
    fields_usable            = rsp_q.fields;
    fields_usable.resp_valid = rsp_q.fields.resp_valid && !leaving;
  end

  // A remote request can only be blocked while it waits for a tracker, and
  // a blocked one releases what it acquired
  always_comb begin
    if (FORWARD) begin
      decision = tc_forward(rsp_q.status, rsp_q.agent, fields_usable, active, write);
      if (leaving && (rsp_q.status == TRS_ACQUIRED)) begin
        decision.keep.resp_valid = rsp_q.fields.resp_valid;
      end
    end else begin
      decision = unless_blocked(tc_decide(rsp_q.status, rsp_q.agent, rsp_q.fields, write),
                                blocked);
      if (blocked && (decision.next != RQE_FREE)) begin
        decision.next = RQE_REL_REQ;
        decision.plan = '0;
        decision.keep = rsp_q.fields;
      end
    end
  end

  always_comb begin
    answer_o       = '0;
    answer_o.valid = rsp_valid_q;
    answer_o.index = index;
    answer_o.next  = RQE_DONE_REQ;
    if (state_i[read_index] == RQE_ACQ_WAIT) begin
      answer_o = decided_answer(rsp_valid_q, index, decision);
    end
  end

  logic unused_rsp_fields;

  assign unused_rsp_fields = ^{rsp_q.id[TAG_ID_W-1:RQE_IDX_W], rsp_q.addr, rsp_q.way, rsp_q.state};

  `TSY_ASSERT_IF(a_release_bound, rsp_valid_q && (state_i[index] == RQE_REL_WAIT),
                 (rsp_q.status == TRS_OK) || (rsp_q.status == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_answer_entry, rsp_valid_q,
                 (entry_i[index].forward == FORWARD) && !entry_i[index].local_line, clk_i,
                 rst_ni)

endmodule
