// =============================================================================
// tb_flit_packer_check.sv : packet framing and peer credit checker
// =============================================================================

module tb_flit_packer_check
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_en_i,

    // Peer credits
    input logic          peer_crd_valid_i,
    input tsy_crd_cnt_t  peer_crd_i,
    input logic          peer_init_valid_i,
    input tsy_crd_init_t peer_init_i,

    // Flits to the CXS port
    input logic                       tx_flit_valid_o,
    input logic                       tx_flit_ready_i,
    input logic          [FLIT_W-1:0] tx_flit_data_o,
    input tsy_cxs_cntl_t              tx_flit_cntl_o
);

  localparam int unsigned CHUNK_W = CHUNK_BYTES * 8;
  localparam int unsigned HELD_W = CRD_CNT_W + 1;
  localparam int unsigned SUM_W = HELD_W + 3;

  typedef logic [HELD_W-1:0] held_t;

  // ===========================================================================
  // Sent flit
  // ===========================================================================

  logic                       sent;
  logic     [            1:0] start;
  logic     [1:0][      1:0] start_chunk;
  logic     [1:0][      1:0] end_chunk;
  tsy_hdr_t [1:0]             start_hdr;
  logic     [1:0]             start_line;
  logic     [1:0]             start_class;
  logic     [1:0][CQ_W-1:0]  start_queue;
  logic     [1:0]             start_known;

  assign sent           = rst_ni && link_en_i && tx_flit_valid_o && tx_flit_ready_i;
  assign start          = tx_flit_cntl_o.start;
  assign start_chunk[0] = tx_flit_cntl_o.start0_ptr;
  assign start_chunk[1] = tx_flit_cntl_o.start1_ptr;
  assign end_chunk[0]   = tx_flit_cntl_o.end0_ptr[3:2];
  assign end_chunk[1]   = tx_flit_cntl_o.end1_ptr[3:2];

  // Header of each start, read from its chunk
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      start_hdr[s]   = tsy_hdr_t'(tx_flit_data_o[start_chunk[s]*CHUNK_W+:CHUNK_W]);
      start_line[s]  = start_hdr[s].has_data;
      start_class[s] = (start_hdr[s].cls != CLS_LINK);
      start_known[s] = 1'b1;
      unique case (start_hdr[s].cls)
        CLS_REQ: begin
          start_queue[s] = CQ_W'(start_hdr[s].lane);
          start_known[s] = (start_hdr[s].lane < LANE_W'(NUM_LANES));
        end
        CLS_PER: start_queue[s] = CQ_PER;
        CLS_RSP: start_queue[s] = CQ_RSP;
        CLS_WB: start_queue[s] = CQ_WB;
        CLS_LINK: begin
          start_queue[s] = '0;
          start_known[s] = !start_hdr[s].has_data;
        end
        default: begin
          start_queue[s] = '0;
          start_known[s] = 1'b0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Packet framing
  // ===========================================================================

  // A header-only packet ends in its own chunk. A line packet is five chunks,
  // so it always runs into the next flit and ends there in its start chunk.
  logic       open_q;
  logic [1:0] open_chunk_q;
  logic       open_d;
  logic [1:0] open_chunk_d;
  logic [1:0] expect_count;
  logic [2:0][1:0] expect_chunk;
  logic [1:0] cntl_count;
  logic       cntl_legal;
  logic       starts_in_order;
  logic       ends_match;
  logic       frame_ok;

  always_comb begin
    cntl_legal = (tx_flit_cntl_o.start != 2'b10) && (tx_flit_cntl_o.end_ != 2'b10)
               && (!start[1] || (start_chunk[1] > start_chunk[0]))
               && (!tx_flit_cntl_o.end_[1] || (end_chunk[1] > end_chunk[0]))
               && (!tx_flit_cntl_o.end_[0] || (tx_flit_cntl_o.end0_ptr[1:0] == 2'b11))
               && (!tx_flit_cntl_o.end_[1] || (tx_flit_cntl_o.end1_ptr[1:0] == 2'b11));

    // Starts follow the carried end, and only the last start may hold a line
    starts_in_order = 1'b1;
    if (open_q && start[0] && (start_chunk[0] <= open_chunk_q)) starts_in_order = 1'b0;
    if (start[1] && start_line[0]) starts_in_order = 1'b0;

    // Ends the flit must mark, in chunk order
    expect_count = '0;
    expect_chunk = '0;
    if (open_q) begin
      expect_chunk[0] = open_chunk_q;
      expect_count    = 2'd1;
    end
    for (int s = 0; s < 2; s++) begin
      if (start[s] && !start_line[s]) begin
        expect_chunk[expect_count] = start_chunk[s];
        expect_count               = expect_count + 2'd1;
      end
    end

    cntl_count = 2'(tx_flit_cntl_o.end_[0]) + 2'(tx_flit_cntl_o.end_[1]);
    ends_match = (expect_count <= 2'd2) && (cntl_count == expect_count)
               && (!tx_flit_cntl_o.end_[0] || (end_chunk[0] == expect_chunk[0]))
               && (!tx_flit_cntl_o.end_[1] || (end_chunk[1] == expect_chunk[1]));

    frame_ok = cntl_legal && starts_in_order && ends_match && (start[0] || !start[1]);

    open_d       = 1'b0;
    open_chunk_d = '0;
    for (int s = 0; s < 2; s++) begin
      if (start[s] && start_line[s]) begin
        open_d       = 1'b1;
        open_chunk_d = start_chunk[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_chunk_q <= '0;
    end else if (!link_en_i) begin
      open_q       <= 1'b0;
      open_chunk_q <= '0;
    end else if (sent) begin
      open_q       <= open_d;
      open_chunk_q <= open_chunk_d;
    end
  end

  // ===========================================================================
  // Peer receive buffer
  // ===========================================================================

  // Counts of the packets the peer holds, from the flits sent and the
  // credits it returned. Returns are taken in the cycle the packer takes them.
  logic                              init_seen_q;
  tsy_crd_init_t                     init_q;
  held_t         [       NUM_CQ-1:0] held_hdr_q;
  held_t         [RXB_HDR_BANKS-1:0] held_bank_q;
  held_t         [       NUM_DQ-1:0] held_data_q;
  held_t         [       NUM_CQ-1:0] held_hdr_d;
  held_t         [RXB_HDR_BANKS-1:0] held_bank_d;
  held_t         [       NUM_DQ-1:0] held_data_d;
  logic                              return_taken;
  logic                              return_held;
  logic                              class_known;
  logic                              class_after_init;

  assign return_taken = rst_ni && link_en_i && peer_crd_valid_i && init_seen_q && !peer_init_valid_i;

  always_comb begin
    held_hdr_d       = held_hdr_q;
    held_bank_d      = held_bank_q;
    held_data_d      = held_data_q;
    return_held      = 1'b1;
    class_known      = 1'b1;
    class_after_init = 1'b1;

    if (return_taken) begin
      for (int q = 0; q < NUM_CQ; q++) begin
        if (HELD_W'(peer_crd_i.hdr[q]) > held_hdr_q[q]) return_held = 1'b0;
        held_hdr_d[q] = held_hdr_q[q] - HELD_W'(peer_crd_i.hdr[q]);
      end
      for (int b = 0; b < RXB_HDR_BANKS; b++) begin
        if (HELD_W'(peer_crd_i.bank[b]) > held_bank_q[b]) return_held = 1'b0;
        held_bank_d[b] = held_bank_q[b] - HELD_W'(peer_crd_i.bank[b]);
      end
      for (int d = 0; d < NUM_DQ; d++) begin
        if (HELD_W'(peer_crd_i.data[d]) > held_data_q[d]) return_held = 1'b0;
        held_data_d[d] = held_data_q[d] - HELD_W'(peer_crd_i.data[d]);
      end
    end

    if (sent) begin
      for (int s = 0; s < 2; s++) begin
        if (start[s]) begin
          if (!start_known[s]) class_known = 1'b0;
          if (start_class[s] && !init_seen_q) class_after_init = 1'b0;
          if (start_class[s]) begin
            held_hdr_d[start_queue[s]] = held_hdr_d[start_queue[s]] + 1'b1;
            held_bank_d[start_hdr[s].bank] = held_bank_d[start_hdr[s].bank] + 1'b1;
            if (start_line[s]) begin
              held_data_d[start_queue[s] == CQ_WB] = held_data_d[start_queue[s] == CQ_WB] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      init_q      <= '0;
      held_hdr_q  <= '0;
      held_bank_q <= '0;
      held_data_q <= '0;
    end else if (!link_en_i) begin
      init_seen_q <= 1'b0;
      init_q      <= '0;
      held_hdr_q  <= '0;
      held_bank_q <= '0;
      held_data_q <= '0;
    end else if (peer_init_valid_i) begin
      init_seen_q <= 1'b1;
      init_q      <= peer_init_i;
      held_hdr_q  <= '0;
      held_bank_q <= '0;
      held_data_q <= '0;
    end else begin
      held_hdr_q  <= held_hdr_d;
      held_bank_q <= held_bank_d;
      held_data_q <= held_data_d;
    end
  end

  // Headers over a class reserve take shared slots, and so do lines
  logic [SUM_W-1:0] hdr_over;
  logic [SUM_W-1:0] data_over;
  logic             banks_ok;
  logic             credits_ok;

  always_comb begin
    hdr_over = '0;
    for (int q = 0; q < NUM_CQ; q++) begin
      if (held_hdr_q[q] > HELD_W'(init_q.hdr_rsv[q])) begin
        hdr_over = hdr_over + SUM_W'(held_hdr_q[q] - HELD_W'(init_q.hdr_rsv[q]));
      end
    end
    data_over = '0;
    for (int d = 0; d < NUM_DQ; d++) begin
      if (held_data_q[d] > HELD_W'(init_q.data_rsv[d])) begin
        data_over = data_over + SUM_W'(held_data_q[d] - HELD_W'(init_q.data_rsv[d]));
      end
    end
    banks_ok = 1'b1;
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      if (held_bank_q[b] > HELD_W'(RXB_HDR_PER_BANK)) banks_ok = 1'b0;
    end
    credits_ok = banks_ok && (hdr_over <= SUM_W'(init_q.hdr_shared))
               && (data_over <= SUM_W'(init_q.data_shared));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic gap;
  logic init_once;

  assign gap       = rst_ni && link_en_i && open_q && tx_flit_ready_i && !tx_flit_valid_o;
  assign init_once = !(rst_ni && link_en_i && peer_init_valid_i && init_seen_q);

`ifdef FORMAL

  // The peer returns only what it holds and announces its credits once a link-up
  always_comb begin
    if (rst_ni) begin
      f_return_held : assume (!return_taken || return_held);
      f_init_once : assume (init_once);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_frame : assert (!sent || frame_ok);
      p_no_gap : assert (!gap);
      p_class_known : assert (!sent || (class_known && class_after_init));
      p_credits : assert (credits_ok);
      c_carried_end : cover (sent && open_q && start[0]);
      c_two_ends : cover (sent && (cntl_count == 2'd2));
      c_shared_used : cover ((init_q.hdr_shared != '0) && (hdr_over == SUM_W'(init_q.hdr_shared)));
    end
  end

`else

  a_return_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_taken |-> return_held)
  else $error("%m: peer returned credits it does not hold");

  a_init_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_en_i && init_seen_q |-> !peer_init_valid_i)
  else $error("%m: second link-up packet without a link reset");

  a_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |-> frame_ok)
  else $error("%m: flit framing broken (starts %b, ends %b)", start, tx_flit_cntl_o.end_);

  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_en_i && open_q && tx_flit_ready_i |-> tx_flit_valid_o)
  else $error("%m: gap inside a packet");

  a_class_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |-> class_known && class_after_init)
  else $error("%m: class packet of no queue, or before the peer credits");

  a_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_ok)
  else $error("%m: peer receive buffer over its credits");

  c_two_ends : cover property (@(posedge clk_i) disable iff (!rst_ni) sent && (cntl_count == 2'd2));

  c_carry_and_two_starts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent && open_q && (start == 2'b11));

`endif

endmodule

`ifndef FORMAL
bind tsy_flit_packer tb_flit_packer_check u_flit_packer_check (.link_en_i(link_en_q), .*);
`endif
