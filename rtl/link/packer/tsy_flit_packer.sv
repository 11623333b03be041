// =============================================================================
// tsy_flit_packer.sv : flit packer of one CXS port
// =============================================================================

`include "tsy_assert.svh"

module tsy_flit_packer
  import tsy_pkg::*;
  import tsy_flit_packer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [SOCKET_W-1:0] peer_id_i,
    input logic                link_en_next_i,
    input logic                lc_up_req_i,
    input logic                link_up_next_i,
    input logic [         7:0] crd_idle_i,
    input logic [         7:0] req_starve_i,

    // Packets from the router
    input  logic     [NUM_CQ-1:0] pkt_valid_i,
    output logic     [NUM_CQ-1:0] pkt_ready_o,
    input  tsy_pkt_t [NUM_CQ-1:0] pkt_i,

    // Credits owed to the peer
    input  tsy_crd_cnt_t rtn_owed_i,
    output tsy_crd_cnt_t rtn_taken_o,

    // Credits granted by the peer
    input logic          peer_crd_valid_i,
    input tsy_crd_cnt_t  peer_crd_i,
    input logic          peer_init_valid_i,
    input tsy_crd_init_t peer_init_i,

    // Flits to the CXS port
    output logic                       tx_flit_valid_o,
    input  logic                       tx_flit_ready_i,
    output logic          [FLIT_W-1:0] tx_flit_data_o,
    output tsy_cxs_cntl_t              tx_flit_cntl_o,
    output logic                       tx_packet_open_o,

    // No packet staged, no flit on its way out and none held by the peer
    output logic idle_o,

    // Counter events
    output logic       stat_flit_o,
    output logic [6:0] stat_bytes_o,
    output logic       stat_crd_stall_o
);

  // ===========================================================================
  // Reset and flush
  // ===========================================================================

  // The link enable is registered here from its next value, so that the
  // scheduler and the credit counts start from local flops instead of a wide
  // net from the link agent.
  logic link_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_en_q <= 1'b0;
    end else begin
      link_en_q <= link_en_next_i;
    end
  end

  // Ready and scheduling stay off in reset and in the first cycle after it
  logic active_q;
  logic flush_q;
  logic flushing;
  logic out_empty;
  logic flit_valid;

  assign flushing = flush_q || !link_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      flush_q  <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (!link_en_q) begin
        flush_q <= 1'b1;
      end else if (out_empty && !flit_valid) begin
        flush_q <= 1'b0;
      end
    end
  end

  // Starvation limit
  // The limit comes from a control register, so it is taken a cycle late to
  // keep the wait compare off the input port on the header credit path.
  logic [7:0] req_starve_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_starve_q <= '1;
    end else begin
      req_starve_q <= req_starve_i;
    end
  end

  // ===========================================================================
  // Staging queues
  // ===========================================================================

  logic          [NUM_CQ-1:0][STAGE_WINDOW-1:0] head_valid;
  tsy_pk_entry_t [NUM_CQ-1:0][STAGE_WINDOW-1:0] head;
  logic          [NUM_CQ-1:0][             1:0] pop_count;
  logic          [NUM_CQ-1:0]                   line_pop;
  logic          [NUM_CQ-1:0][ LINE_CODE_W-1:0] line_code;
  logic                                         unused_line_code;
  logic          [NUM_CQ-1:0]                   stage_ready;
  logic          [NUM_CQ-1:0]                   staged;

  for (genvar q = 0; q < NUM_CQ; q++) begin : gen_stage
    tsy_flit_packer_stage #(
        .HAS_LINE(q >= int'(CQ_RSP))
    ) u_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (!link_en_q),
        .push_valid_i(pkt_valid_i[q] && active_q && link_en_q),
        .push_ready_o(stage_ready[q]),
        .push_pkt_i  (pkt_i[q]),
        .head_valid_o(head_valid[q]),
        .head_o      (head[q]),
        .pop_count_i (pop_count[q]),
        .line_pop_i  (line_pop[q]),
        .line_code_o (line_code[q]),
        .staged_o    (staged[q])
    );
  end

  // Staged packets are discarded while the link enable is low, and nothing is taken
  assign pkt_ready_o = stage_ready & {NUM_CQ{active_q && link_en_q}};

  // Only the response and writeback queues hold lines
  assign unused_line_code = ^line_code[CQ_PER:CQ_REQ0];

  // ===========================================================================
  // Peer class credits
  // ===========================================================================

  logic                          usable;
  logic [       NUM_CQ-1:0]      hdr_rsv_one;
  logic [       NUM_CQ-1:0]      hdr_rsv_two;
  logic                          hdr_shared_one;
  logic                          hdr_shared_two;
  logic [RXB_HDR_BANKS-1:0]      bank_one;
  logic                          bank_prefer;
  logic [       NUM_DQ-1:0]      data_one;
  logic [       NUM_CQ-1:0][1:0] hdr_take;
  logic [RXB_HDR_BANKS-1:0]      bank_take;
  logic [       NUM_DQ-1:0]      data_take;
  logic                          credits_home;

  tsy_flit_packer_credits u_credits (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_en_i       (link_en_q),
      .link_en_next_i  (link_en_next_i),
      .link_up_next_i  (link_up_next_i),
      .init_valid_i    (peer_init_valid_i),
      .init_i          (peer_init_i),
      .return_valid_i  (peer_crd_valid_i),
      .return_i        (peer_crd_i),
      .hdr_take_i      (hdr_take),
      .bank_take_i     (bank_take),
      .data_take_i     (data_take),
      .usable_o        (usable),
      .hdr_rsv_one_o   (hdr_rsv_one),
      .hdr_rsv_two_o   (hdr_rsv_two),
      .hdr_shared_one_o(hdr_shared_one),
      .hdr_shared_two_o(hdr_shared_two),
      .bank_one_o      (bank_one),
      .bank_prefer_o   (bank_prefer),
      .data_one_o      (data_one),
      .all_home_o      (credits_home)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  tsy_pk_flit_t                 flit;
  logic         [OUT_CNT_W-1:0] out_count;
  logic                         space;

  // The flit in the builder lands in the output queue next cycle
  assign space = (OUT_CNT_W'(out_count) + OUT_CNT_W'(flit_valid)) < OUT_CNT_W'(OUT_DEPTH);

  tsy_flit_packer_sched u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .socket_id_i     (socket_id_i),
      .peer_id_i       (peer_id_i),
      .link_en_i       (link_en_q),
      .init_valid_i    (peer_init_valid_i),
      .enable_i        (active_q && !flushing),
      .space_i         (space),
      .lc_up_req_i     (lc_up_req_i),
      .crd_idle_i      (crd_idle_i),
      .req_starve_i    (req_starve_q),
      .head_valid_i    (head_valid),
      .head_i          (head),
      .pop_count_o     (pop_count),
      .line_pop_o      (line_pop),
      .usable_i        (usable),
      .hdr_rsv_one_i   (hdr_rsv_one),
      .hdr_rsv_two_i   (hdr_rsv_two),
      .hdr_shared_one_i(hdr_shared_one),
      .hdr_shared_two_i(hdr_shared_two),
      .bank_one_i      (bank_one),
      .bank_prefer_i   (bank_prefer),
      .data_one_i      (data_one),
      .hdr_take_o      (hdr_take),
      .bank_take_o     (bank_take),
      .data_take_o     (data_take),
      .crd_stall_o     (stat_crd_stall_o),
      .rtn_owed_i      (rtn_owed_i),
      .rtn_taken_o     (rtn_taken_o),
      .flit_valid_o    (flit_valid),
      .flit_o          (flit)
  );

  // ===========================================================================
  // Flit builder and output queue
  // ===========================================================================

  logic        build_valid;
  tsy_pk_out_t build_out;
  logic        out_push;
  logic        out_ready;
  logic        out_valid;
  tsy_pk_out_t out_head;

  tsy_flit_packer_build u_build (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flit_valid_i(flit_valid),
      .flit_i      (flit),
      .line_code_i ({line_code[CQ_WB], line_code[CQ_RSP]}),
      .out_valid_o (build_valid),
      .out_o       (build_out)
  );

  assign out_push = build_valid && !flushing;

  tsy_fifo #(
      .WIDTH($bits(tsy_pk_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(out_ready),
      .push_data_i (build_out),
      .pop_valid_o (out_valid),
      .pop_ready_i (tx_flit_ready_i || flushing),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  // Idle also waits for the peer to free every packet sent
  logic pipe_empty;

  assign pipe_empty      = (staged == '0) && !flit_valid && !build_valid && !out_valid;

  assign out_empty       = !out_valid;
  assign idle_o          = pipe_empty && credits_home;
  assign tx_flit_valid_o = out_valid && !flushing;
  assign tx_flit_data_o  = out_head.data;
  assign tx_flit_cntl_o  = out_head.cntl;
  assign stat_flit_o     = tx_flit_valid_o && tx_flit_ready_i;
  assign stat_bytes_o    = stat_flit_o ? out_head.bytes : '0;

  // ===========================================================================
  // Packet open on the link
  // ===========================================================================

  // Set once a sent flit leaves a packet unfinished, cleared by the flit that ends it
  logic       packet_open_d;
  logic       packet_open_q;
  logic [1:0] head_starts;
  logic [1:0] head_ends;

  assign head_starts = 2'(out_head.cntl.start[0]) + 2'(out_head.cntl.start[1]);
  assign head_ends   = 2'(out_head.cntl.end_[0]) + 2'(out_head.cntl.end_[1]);

  always_comb begin
    packet_open_d = packet_open_q;
    if (flushing) begin
      packet_open_d = 1'b0;
    end else if (stat_flit_o) begin
      packet_open_d = (2'(packet_open_q) + head_starts) > head_ends;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q <= 1'b0;
    end else begin
      packet_open_q <= packet_open_d;
    end
  end

  assign tx_packet_open_o = packet_open_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_out_push_room, out_push, out_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_hold, tx_flit_valid_o && !tx_flit_ready_i,
                 ##1 (!link_en_q || (tx_flit_valid_o && $stable(tx_flit_data_o) && $stable
                 (tx_flit_cntl_o))), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cntl_start_fill, tx_flit_valid_o, tx_flit_cntl_o.start != 2'b10, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cntl_end_fill, tx_flit_valid_o, tx_flit_cntl_o.end_ != 2'b10, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cntl_end_error, tx_flit_valid_o,
                 (tx_flit_cntl_o.end_error & ~tx_flit_cntl_o.end_) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cntl_start_order, tx_flit_valid_o && tx_flit_cntl_o.start[1],
                 tx_flit_cntl_o.start1_ptr > tx_flit_cntl_o.start0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cntl_end_order, tx_flit_valid_o && tx_flit_cntl_o.end_[1],
                 tx_flit_cntl_o.end1_ptr > tx_flit_cntl_o.end0_ptr, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_open_needs_end, tx_flit_valid_o && packet_open_q, tx_flit_cntl_o.end_[0], clk_i,
                 rst_ni)
  `TSY_ASSERT_KNOWN(a_tx_valid_known, tx_flit_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tx_cntl_known, tx_flit_valid_o, !$isunknown(tx_flit_cntl_o), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_ready_known, pkt_ready_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_taken_known, rtn_taken_o, clk_i, rst_ni)

  // The router withdraws its copies when a fault takes the port down
  for (genvar q = 0; q < NUM_CQ; q++) begin : gen_push_check
    `TSY_ASSERT(
        a_push_stable,
        pkt_valid_i[q] && !pkt_ready_o[q] |=> !link_en_q || (pkt_valid_i[q] && $stable(pkt_i[q])),
        clk_i, rst_ni)
  end

endmodule
