// =============================================================================
// tsy_rxb_commit.sv : slot allocation, queue pushes and link control
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_commit
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,

    // Packets of one flit from the extractor
    input tsy_rxb_start_t [MAX_PKT_PER_FLIT-1:0] start_i,
    input tsy_rxb_end_t   [MAX_PKT_PER_FLIT-1:0] end_i,
    input logic           [          LINE_W-1:0] line_i,
    input logic                                  open_valid_i,
    input logic                                  open_start_i,
    input logic                                  kill_open_i,

    // Header banks
    output logic     [RXB_HDR_BANKS-1:0]                    hdr_alloc_o,
    output tsy_hdr_t [RXB_HDR_BANKS-1:0]                    hdr_alloc_data_o,
    output logic     [RXB_HDR_BANKS-1:0][      HDR_CHK_W-1:0] hdr_alloc_check_o,
    input  logic     [RXB_HDR_BANKS-1:0]                    hdr_avail_i,
    input  logic     [RXB_HDR_BANKS-1:0][RXB_HDR_IDX_W-1:0] hdr_idx_i,

    // Line array
    output logic                      line_alloc_o,
    output logic [        LINE_W-1:0] line_alloc_data_o,
    input  logic                      line_avail_i,
    input  logic [RXB_DATA_IDX_W-1:0] line_idx_i,

    // Stored packets in flit order
    output logic          [MAX_PKT_PER_FLIT-1:0]             push_valid_o,
    output tsy_cq_e       [MAX_PKT_PER_FLIT-1:0]             push_cq_o,
    output logic          [MAX_PKT_PER_FLIT-1:0][SLOT_W-1:0] push_slot_o,
    output tsy_rxb_meta_t [MAX_PKT_PER_FLIT-1:0]             push_meta_o,

    // Header slots released and credits owed for discarded packets
    output logic         [MAX_PKT_PER_FLIT:0]             free_valid_o,
    output logic         [MAX_PKT_PER_FLIT:0][SLOT_W-1:0] free_slot_o,
    output tsy_rxb_owe_t [       OWE_END-1:0]             owe_o,

    // Peer credits and link-up
    output logic          peer_crd_valid_o,
    output tsy_crd_cnt_t  peer_crd_o,
    output logic          peer_init_valid_o,
    output tsy_crd_init_t peer_init_o,
    output logic          peer_up_o,

    output logic [LINK_END_ERROR_W-1:0] end_error_o
);

  localparam int unsigned PAIR = MAX_PKT_PER_FLIT;

  logic open_ok_d, open_ok_q;
  logic [SLOT_W-1:0] open_slot_d, open_slot_q;

  // ===========================================================================
  // Header slots for the starts
  // ===========================================================================

  logic [PAIR-1:0]             stored;
  logic [PAIR-1:0]             start_bank;
  logic [PAIR-1:0][SLOT_W-1:0] start_slot;
  logic [PAIR-1:0]             start_ok;

  // Each start's header is encoded before the bank picks it, so that the
  // check bits of a bank's write do not wait for the choice of start
  tsy_hdr_t [PAIR-1:0]                start_hdr;
  logic     [PAIR-1:0][HDR_CHK_W-1:0] start_check;

  for (genvar k = 0; k < PAIR; k++) begin : g_start_enc
    always_comb begin
      start_hdr[k]     = start_i[k].hdr;
      start_hdr[k].crd = '0;
    end

    tsy_secded_enc #(
        .DATA_W(HDR_W)
    ) u_enc (
        .data_i (start_hdr[k]),
        .check_o(start_check[k])
    );
  end

  always_comb begin
    hdr_alloc_o       = '0;
    hdr_alloc_data_o  = '0;
    hdr_alloc_check_o = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      stored[k]     = start_i[k].valid && (start_i[k].hdr.cls != CLS_LINK);
      start_bank[k] = start_i[k].hdr.bank;
      start_slot[k] = {start_bank[k], hdr_idx_i[start_bank[k]]};
      start_ok[k]   = stored[k] && hdr_avail_i[start_bank[k]];
      if (stored[k]) begin
        hdr_alloc_o[start_bank[k]]          = 1'b1;
        hdr_alloc_data_o[start_bank[k]]  = start_hdr[k];
        hdr_alloc_check_o[start_bank[k]] = start_check[k];
      end
    end
  end

  // ===========================================================================
  // Ends: store, discard or consume
  // ===========================================================================

  logic [PAIR-1:0]             end_link;
  logic [PAIR-1:0]             end_ok;
  logic [PAIR-1:0][SLOT_W-1:0] end_slot;
  logic [PAIR-1:0]             end_line;

  always_comb begin
    push_valid_o      = '0;
    push_cq_o         = '{default: CQ_REQ0};
    push_slot_o       = '0;
    push_meta_o       = '0;
    free_valid_o      = '0;
    free_slot_o       = '0;
    owe_o             = '0;
    line_alloc_o      = 1'b0;
    line_alloc_data_o = line_i;

    for (int unsigned j = 0; j < PAIR; j++) begin
      unique case (end_i[j].src)
        SRC_START0: begin
          end_slot[j] = start_slot[0];
          end_ok[j]   = start_ok[0];
        end
        SRC_START1: begin
          end_slot[j] = start_slot[1];
          end_ok[j]   = start_ok[1];
        end
        default: begin
          end_slot[j] = open_slot_q;
          end_ok[j]   = open_ok_q;
        end
      endcase
      end_link[j] = end_i[j].hdr.cls == CLS_LINK;

      // Only a packet that straddled into this flit can carry a line
      end_line[j] = end_i[j].hdr.has_data && (end_i[j].src == SRC_OPEN);

      if (end_i[j].valid && !end_link[j]) begin
        if (end_i[j].end_error) begin
          free_valid_o[j] = end_ok[j];
          free_slot_o[j] = end_slot[j];
          owe_o[j] = '{
              valid: 1'b1,
              cq: cq_of(end_i[j].hdr.cls, end_i[j].hdr.lane),
              bank: end_i[j].hdr.bank,
              has_data: end_i[j].hdr.has_data
          };
        end else begin
          push_valid_o[j]         = end_ok[j];
          push_cq_o[j]            = cq_of(end_i[j].hdr.cls, end_i[j].hdr.lane);
          push_slot_o[j]          = end_slot[j];
          push_meta_o[j].has_data = end_line[j];
          push_meta_o[j].line     = line_idx_i;
          push_meta_o[j].poison   = end_i[j].poison;
          if (end_line[j]) begin
            line_alloc_o = end_ok[j];
          end
        end
      end
    end

    // Open packet cut by an error or by the link enable
    free_valid_o[PAIR] = kill_open_i && open_ok_q;
    free_slot_o[PAIR]  = open_slot_q;
  end

  // Slot of the packet that stays open
  always_comb begin
    open_ok_d   = open_ok_q;
    open_slot_d = open_slot_q;
    if (open_valid_i) begin
      open_ok_d   = start_ok[open_start_i];
      open_slot_d = start_slot[open_start_i];
    end else if (kill_open_i || (end_i[0].valid && end_i[0].src == SRC_OPEN)) begin
      open_ok_d = 1'b0;
    end
  end

  // ===========================================================================
  // Credits granted by the peer and link-up
  // ===========================================================================

  tsy_crd_cnt_t                         crd_sum;
  logic                                 init_seen;
  tsy_crd_init_t                        init_value;
  logic          [LINK_END_ERROR_W-1:0] end_error_seen;

  always_comb begin
    crd_sum        = '0;
    init_seen      = 1'b0;
    init_value     = '0;
    end_error_seen = '0;
    for (int unsigned j = 0; j < PAIR; j++) begin
      if (end_i[j].valid) begin
        for (int unsigned q = 0; q < NUM_CQ; q++) begin
          crd_sum.hdr[q] += CRD_CNT_W'(end_i[j].hdr.crd.hdr[q]);
        end
        for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
          crd_sum.bank[b] += CRD_CNT_W'(end_i[j].hdr.crd.bank[b]);
        end
        for (int unsigned d = 0; d < NUM_DQ; d++) begin
          crd_sum.data[d] += CRD_CNT_W'(end_i[j].hdr.crd.data[d]);
        end
        end_error_seen += LINK_END_ERROR_W'(end_i[j].end_error);
        if (end_link[j] && !end_i[j].end_error && end_i[j].hdr.opcode == OP_LC_UP) begin
          init_seen  = 1'b1;
          init_value = end_i[j].hdr.addr[$bits(tsy_crd_init_t)-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ok_q         <= 1'b0;
      open_slot_q       <= '0;
      peer_crd_valid_o  <= 1'b0;
      peer_crd_o        <= '0;
      peer_init_valid_o <= 1'b0;
      peer_init_o       <= '0;
      peer_up_o         <= 1'b0;
      end_error_o       <= '0;
    end else begin
      open_ok_q         <= open_ok_d;
      open_slot_q       <= open_slot_d;
      peer_crd_valid_o  <= end_i[0].valid || end_i[1].valid;
      peer_crd_o        <= crd_sum;
      peer_init_valid_o <= init_seen && link_en_i;
      if (init_seen) begin
        peer_init_o <= init_value;
      end
      peer_up_o   <= link_en_i && (peer_up_o || init_seen);
      end_error_o <= end_error_seen;
    end
  end

  `TSY_ASSERT_IF(a_banks_differ, stored[0] && stored[1], start_bank[0] != start_bank[1], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_line_slot, line_alloc_o, line_avail_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_open_end_owned,
                 end_i[0].valid && end_i[0].src == SRC_OPEN && end_i[0].hdr.cls != CLS_LINK,
                 open_ok_q, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_line, end_line[0] && end_i[0].valid, !(end_line[1] && end_i[1].valid),
                 clk_i, rst_ni)

endmodule
