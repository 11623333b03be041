// =============================================================================
// tsy_flit_packer_sched.sv : class arbitration and flit scheduling
// =============================================================================

`include "tsy_assert.svh"

module tsy_flit_packer_sched
  import tsy_pkg::*;
  import tsy_flit_packer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [SOCKET_W-1:0] peer_id_i,
    input logic                link_en_i,
    input logic                init_valid_i,
    input logic                enable_i,
    input logic                space_i,
    input logic                lc_up_req_i,
    input logic [  IDLE_W-1:0] crd_idle_i,
    input logic [STARVE_W-1:0] req_starve_i,

    // Staging heads
    input  logic          [NUM_CQ-1:0][STAGE_WINDOW-1:0] head_valid_i,
    input  tsy_pk_entry_t [NUM_CQ-1:0][STAGE_WINDOW-1:0] head_i,
    output logic          [NUM_CQ-1:0][             1:0] pop_count_o,
    output logic          [NUM_CQ-1:0]                   line_pop_o,

    // Peer class credits
    input  logic                          usable_i,
    input  logic [       NUM_CQ-1:0]      hdr_rsv_one_i,
    input  logic [       NUM_CQ-1:0]      hdr_rsv_two_i,
    input  logic                          hdr_shared_one_i,
    input  logic                          hdr_shared_two_i,
    input  logic [RXB_HDR_BANKS-1:0]      bank_one_i,
    input  logic                          bank_prefer_i,
    input  logic [       NUM_DQ-1:0]      data_one_i,
    output logic [       NUM_CQ-1:0][1:0] hdr_take_o,
    output logic [RXB_HDR_BANKS-1:0]      bank_take_o,
    output logic [       NUM_DQ-1:0]      data_take_o,
    output logic                          crd_stall_o,

    // Credits owed to the peer
    input  tsy_crd_cnt_t rtn_owed_i,
    output tsy_crd_cnt_t rtn_taken_o,

    // Scheduled flit
    output logic         flit_valid_o,
    output tsy_pk_flit_t flit_o
);

  localparam int unsigned GROUP = 3;
  localparam int unsigned FIELDS = NUM_CQ + RXB_HDR_BANKS + NUM_DQ;
  localparam logic [POS_W-1:0] FULL = POS_W'(CHUNKS_PER_FLIT);

  typedef logic [FIELDS-1:0][CRD_CNT_W-1:0] crd_fields_t;
  typedef logic [FIELDS-1:0][CRD_RTN_W-1:0] rtn_fields_t;

  function automatic logic dq_of(int unsigned q);
    return (q == int'(CQ_WB));
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic [POS_W-1:0] carry_d, carry_q;
  logic lc_up_seen_q;
  logic lc_up_pend_d, lc_up_pend_q;
  logic [IDLE_W-1:0] idle_d, idle_q;
  logic lc_ready_q;
  logic [STARVE_W-1:0] wait_d, wait_q;
  logic          go;

  // ===========================================================================
  // Link-control packets
  // ===========================================================================

  tsy_crd_init_t own_init;
  tsy_hdr_t      lc_hdr;
  logic          owed_any;
  logic          lc_credit;

  always_comb begin
    own_init.data_shared = 6'(RXB_DATA_SHARED);
    own_init.data_rsv[DQ_RSP] = 4'(RXB_DATA_RSV_RSP);
    own_init.data_rsv[DQ_WB] = 4'(RXB_DATA_RSV_WB);
    own_init.hdr_shared = 8'(RXB_HDR_SHARED);
    own_init.hdr_rsv[CQ_REQ0] = 4'(RXB_HDR_RSV_REQ);
    own_init.hdr_rsv[CQ_REQ1] = 4'(RXB_HDR_RSV_REQ);
    own_init.hdr_rsv[CQ_REQ2] = 4'(RXB_HDR_RSV_REQ);
    own_init.hdr_rsv[CQ_PER] = 4'(RXB_HDR_RSV_PER);
    own_init.hdr_rsv[CQ_RSP] = 4'(RXB_HDR_RSV_RSP);
    own_init.hdr_rsv[CQ_WB] = 4'(RXB_HDR_RSV_WB);
  end

  // A credit packet waits for at least one idle cycle. The idle count runs
  // while credits are owed and no class packet starts, and credit packets do
  // not end it, so the owed credits then leave back to back. The ready flag
  // drops after a credit packet that takes all that is owed, so it is set
  // only while credits are owed, and the owed sum and the idle limit stay
  // off the start path.
  assign owed_any  = (rtn_owed_i != '0);
  assign lc_credit = lc_ready_q;

  always_comb begin
    lc_hdr        = '0;
    lc_hdr.cls    = CLS_LINK;
    lc_hdr.src    = socket_id_i;
    lc_hdr.dst    = peer_id_i;
    lc_hdr.opcode = lc_up_pend_q ? OP_LC_UP : OP_LC_CREDIT;
    if (lc_up_pend_q) begin
      lc_hdr.addr = LINE_ADDR_W'(own_init);
      lc_hdr.tag  = TAG_W'(RXB_HDR_PER_BANK - 1);
    end
  end

  // ===========================================================================
  // First start
  // ===========================================================================

  logic [NUM_CQ-1:0] head0_valid;
  logic [NUM_CQ-1:0] line0;
  logic [NUM_CQ-1:0] credit1;
  logic [NUM_CQ-1:0] request1;
  logic              slot1_open;
  logic              starving;

  assign slot1_open = (carry_q != FULL);
  assign starving   = (wait_q >= req_starve_i);

  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      head0_valid[q] = head_valid_i[q][0];
      line0[q] = head_i[q][0].hdr.has_data;
      credit1[q]  = usable_i && (hdr_rsv_one_i[q] || hdr_shared_one_i) && (bank_one_i != '0)
                  && (!line0[q] || data_one_i[dq_of(q)]);
      request1[q] = head_valid_i[q][0] && credit1[q] && slot1_open && !lc_up_pend_q;
    end
  end

  assign crd_stall_o = enable_i && ((head0_valid & ~(credit1 & {NUM_CQ{!init_valid_i}})) != '0);

  logic [GROUP-1:0] high_grant1, low_grant1;
  logic [1:0] unused_high_index1, unused_low_index1;
  logic high_any1, low_any1;
  logic          [NUM_CQ-1:0] win1;
  logic                       slot1_class;
  logic                       slot1_lc;
  logic                       slot1_valid;
  tsy_pk_entry_t              slot1_entry;
  logic                       slot1_line;
  logic                       slot1_shared;
  logic                       slot1_high;
  logic                       bank1;

  tsy_rr_arb #(
      .N(GROUP)
  ) u_high_arb1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request1[NUM_CQ-1:GROUP]),
      .advance_i  (go && slot1_class && slot1_high),
      .gnt_o      (high_grant1),
      .gnt_idx_o  (unused_high_index1),
      .gnt_valid_o(high_any1)
  );

  tsy_rr_arb #(
      .N(GROUP)
  ) u_low_arb1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request1[GROUP-1:0]),
      .advance_i  (go && slot1_class && !slot1_high),
      .gnt_o      (low_grant1),
      .gnt_idx_o  (unused_low_index1),
      .gnt_valid_o(low_any1)
  );

  always_comb begin
    slot1_high   = high_any1 && !(starving && low_any1);
    win1         = slot1_high ? {high_grant1, {GROUP{1'b0}}} : {{GROUP{1'b0}}, low_grant1};

    // The peer's link-up packet reloads the class credits, so no class packet
    // starts in its cycle. The winners are cleared instead of the requests,
    // which keeps this late input off the credit checks and the arbiters.
    if (init_valid_i) begin
      win1 = '0;
    end

    slot1_class  = (win1 != '0);
    slot1_lc     = slot1_open && (lc_up_pend_q || (!slot1_class && lc_credit));
    slot1_valid  = slot1_class || slot1_lc;

    slot1_entry  = '0;
    slot1_shared = 1'b0;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      if (win1[q]) begin
        slot1_entry  = head_i[q][0];
        slot1_shared = !hdr_rsv_one_i[q];
      end
    end
    slot1_line = slot1_class && slot1_entry.hdr.has_data;
    bank1      = bank_prefer_i;
  end

  // ===========================================================================
  // Second start
  // ===========================================================================

  // The second start follows a one-chunk first packet. After a carried end only
  // a packet that runs into the next flit fits, or the flit would hold three ends.
  logic              slot2_open;
  logic              need_line2;
  logic [NUM_CQ-1:0] request2;
  logic [NUM_CQ-1:0] cand_valid;
  logic [NUM_CQ-1:0] cand_line;
  logic [NUM_CQ-1:0] cand_hdr_ok;
  logic              bank_ok2;

  assign slot2_open = slot1_valid && !slot1_line && (carry_q < POS_W'(CHUNKS_PER_FLIT - 1));
  assign need_line2 = (carry_q != '0);
  assign bank_ok2   = slot1_class ? bank_one_i[!bank1] : (bank_one_i != '0);

  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      cand_valid[q] = win1[q] ? head_valid_i[q][1] : head_valid_i[q][0];
      cand_line[q]  = win1[q] ? head_i[q][1].hdr.has_data : head_i[q][0].hdr.has_data;
      if (win1[q]) begin
        cand_hdr_ok[q] = hdr_rsv_two_i[q] || (hdr_rsv_one_i[q] && hdr_shared_one_i)
                       || hdr_shared_two_i;
      end else begin
        cand_hdr_ok[q] = hdr_rsv_one_i[q] || (slot1_shared ? hdr_shared_two_i : hdr_shared_one_i);
      end
      request2[q] = slot2_open && usable_i && cand_valid[q] && cand_hdr_ok[q] && bank_ok2
                  && (!cand_line[q] || data_one_i[dq_of(q)]) && (cand_line[q] || !need_line2);
    end
  end

  logic [GROUP-1:0] high_grant2, low_grant2;
  logic [1:0] unused_high_index2, unused_low_index2;
  logic high_any2, low_any2;
  logic          [NUM_CQ-1:0] win2;
  logic                       slot2_valid;
  logic                       slot2_high;
  tsy_pk_entry_t              slot2_entry;
  logic                       slot2_line;
  logic                       bank2;

  tsy_rr_arb #(
      .N(GROUP)
  ) u_high_arb2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request2[NUM_CQ-1:GROUP]),
      .advance_i  (go && slot2_valid && slot2_high),
      .gnt_o      (high_grant2),
      .gnt_idx_o  (unused_high_index2),
      .gnt_valid_o(high_any2)
  );

  tsy_rr_arb #(
      .N(GROUP)
  ) u_low_arb2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request2[GROUP-1:0]),
      .advance_i  (go && slot2_valid && !slot2_high),
      .gnt_o      (low_grant2),
      .gnt_idx_o  (unused_low_index2),
      .gnt_valid_o(low_any2)
  );

  always_comb begin
    slot2_high  = high_any2 && !(starving && low_any2);
    win2        = slot2_high ? {high_grant2, {GROUP{1'b0}}} : {{GROUP{1'b0}}, low_grant2};
    if (init_valid_i) begin
      win2 = '0;
    end
    slot2_valid = (win2 != '0);

    slot2_entry = '0;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      if (win2[q]) begin
        slot2_entry = win1[q] ? head_i[q][1] : head_i[q][0];
      end
    end
    slot2_line = slot2_valid && slot2_entry.hdr.has_data;
    bank2      = slot1_class ? !bank1 : bank1;
  end

  // ===========================================================================
  // Credit returns carried by the starts
  // ===========================================================================

  crd_fields_t owed;
  rtn_fields_t first_rtn, second_rtn;
  crd_fields_t taken;
  logic        first_takes_all;

  assign owed = crd_fields_t'(rtn_owed_i);

  always_comb begin
    first_takes_all = 1'b1;
    for (int unsigned f = 0; f < FIELDS; f++) begin
      if (owed[f] > CRD_CNT_W'(CRD_RTN_MAX)) begin
        first_takes_all = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FIELDS; f++) begin
      logic [CRD_CNT_W-1:0] rest;
      first_rtn[f]  = (owed[f] > CRD_CNT_W'(CRD_RTN_MAX)) ? CRD_RTN_W'(CRD_RTN_MAX)
                                                         : owed[f][CRD_RTN_W-1:0];
      rest = owed[f] - CRD_CNT_W'(first_rtn[f]);
      second_rtn[f] = (rest > CRD_CNT_W'(CRD_RTN_MAX)) ? CRD_RTN_W'(CRD_RTN_MAX)
                                                      : rest[CRD_RTN_W-1:0];
      taken[f]      = (go && slot1_valid ? CRD_CNT_W'(first_rtn[f]) : '0)
                    + (go && slot2_valid ? CRD_CNT_W'(second_rtn[f]) : '0);
    end
  end

  assign rtn_taken_o = tsy_crd_cnt_t'(taken);

  // ===========================================================================
  // Flit descriptor
  // ===========================================================================

  tsy_pk_flit_t flit_d;
  tsy_pk_flit_t flit_q;
  logic         flit_valid_q;

  assign go = enable_i && space_i && ((carry_q != '0) || slot1_valid);

  always_comb begin
    flit_d                   = '0;
    flit_d.carry             = carry_q;
    flit_d.slot_valid        = {slot2_valid, slot1_valid};
    flit_d.slot_line         = {slot2_line, slot1_line};
    flit_d.slot_end_error[0] = slot1_class && slot1_entry.end_error;
    flit_d.slot_end_error[1] = slot2_valid && slot2_entry.end_error;
    flit_d.line_queue        = slot1_line ? win1[CQ_WB] : win2[CQ_WB];

    flit_d.slot_hdr[0]       = slot1_class ? slot1_entry.hdr : lc_hdr;
    flit_d.slot_hdr[0].crd   = tsy_crd_rtn_t'(first_rtn);
    flit_d.slot_hdr[0].bank  = slot1_class && bank1;
    flit_d.slot_hdr[1]       = slot2_entry.hdr;
    flit_d.slot_hdr[1].crd   = tsy_crd_rtn_t'(second_rtn);
    flit_d.slot_hdr[1].bank  = bank2;

    if (slot1_line || slot2_line) begin
      flit_d.chunks = FULL;
      carry_d       = carry_q + (slot1_line ? POS_W'(1) : POS_W'(2));
    end else begin
      flit_d.chunks = carry_q + POS_W'(slot1_valid) + POS_W'(slot2_valid);
      carry_d       = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
    end else begin
      flit_valid_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      flit_q <= flit_d;
    end
  end

  assign flit_valid_o = flit_valid_q;
  assign flit_o       = flit_q;

  // ===========================================================================
  // Queue and credit updates
  // ===========================================================================

  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      pop_count_o[q] = go ? 2'(win1[q]) + 2'(win2[q]) : 2'd0;
      hdr_take_o[q]  = pop_count_o[q];
      line_pop_o[q]  = go && ((win1[q] && slot1_line) || (win2[q] && slot2_line));
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_take_o[b] = go && ((slot1_class && (bank1 == b[0])) || (slot2_valid && (bank2 == b[0])));
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      data_take_o[d] = go && (slot1_line || slot2_line) && (flit_d.line_queue == d[0]);
    end
  end

  // ===========================================================================
  // Carry, link-control and starvation state
  // ===========================================================================

  logic low_waiting;
  logic low_started;
  logic [1:0] high_starts;
  logic class_start;
  logic idle_run;
  logic lc_ready_d;
  logic [IDLE_W-1:0] idle_next;

  assign low_waiting = ((head0_valid[GROUP-1:0] & credit1[GROUP-1:0]) != '0);
  assign low_started = (slot1_class && !slot1_high) || (slot2_valid && !slot2_high);
  assign high_starts = 2'(slot1_class && slot1_high) + 2'(slot2_valid && slot2_high);

  always_comb begin
    lc_up_pend_d = lc_up_pend_q;
    if (!link_en_i || !lc_up_req_i) begin
      lc_up_pend_d = 1'b0;
    end else if (!lc_up_seen_q) begin
      lc_up_pend_d = 1'b1;
    end else if (go && slot1_lc && lc_up_pend_q) begin
      lc_up_pend_d = 1'b0;
    end

    // Idle count and credit packet ready. Both starts imply a first start,
    // so enable and space stand in for go and keep these loads off its net.
    class_start = enable_i && space_i && (slot1_class || slot2_valid);
    idle_run    = link_en_i && owed_any && !class_start;
    idle_next   = (idle_q != '1) ? idle_q + 1'b1 : idle_q;
    idle_d      = idle_run ? idle_next : '0;
    lc_ready_d  = idle_run && (idle_next >= crd_idle_i)
               && !(enable_i && space_i && slot1_lc && first_takes_all);

    wait_d = wait_q;
    if (!link_en_i || (go && low_started)) begin
      wait_d = '0;
    end else if (go && low_waiting && (high_starts != '0)) begin
      wait_d = (wait_q > STARVE_W'('1) - STARVE_W'(high_starts)) ? '1
                                                                 : wait_q + STARVE_W'(high_starts);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q      <= '0;
      lc_up_seen_q <= 1'b0;
      lc_up_pend_q <= 1'b0;
      idle_q       <= '0;
      lc_ready_q   <= 1'b0;
      wait_q       <= '0;
    end else begin
      carry_q      <= !link_en_i ? '0 : go ? carry_d : carry_q;
      lc_up_seen_q <= lc_up_req_i && link_en_i;
      lc_up_pend_q <= lc_up_pend_d;
      idle_q       <= idle_d;
      lc_ready_q   <= lc_ready_d;
      wait_q       <= wait_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_carry_range, carry_q <= FULL, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ready_owes, link_en_i && lc_ready_q, owed_any, clk_i, rst_ni)
  `TSY_ASSERT(a_one_line_start, !(slot1_line && slot2_valid), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_banks_differ, go && slot1_class && slot2_valid, bank1 != bank2, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_second_after_first, slot2_valid, slot1_valid, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_carry_first, go && (carry_q != '0), flit_d.chunks >= carry_q, clk_i, rst_ni)
  `TSY_ASSERT(a_win1_onehot, $onehot0(win1), clk_i, rst_ni)
  `TSY_ASSERT(a_win2_onehot, $onehot0(win2), clk_i, rst_ni)

endmodule
