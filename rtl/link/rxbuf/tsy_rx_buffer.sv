// =============================================================================
// tsy_rx_buffer.sv : receive buffer of one CXS port
// =============================================================================

`include "tsy_assert.svh"

module tsy_rx_buffer
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,

    // Flits from the CXS port
    input  logic                                rx_flit_valid_i,
    input  logic          [         FLIT_W-1:0] rx_flit_data_i,
    input  tsy_cxs_cntl_t                       rx_flit_cntl_i,
    input  logic          [CHUNKS_PER_FLIT-1:0] rx_flit_chunk_perr_i,
    input  logic                                rx_flit_cntl_perr_i,
    output logic                                rx_slot_free_o,

    // Stored packets to the router
    output logic     [NUM_CQ-1:0] pkt_valid_o,
    output tsy_pkt_t [NUM_CQ-1:0] pkt_o,
    input  logic     [NUM_CQ-1:0] pkt_pop_i,

    // Credits owed to the peer
    output tsy_crd_cnt_t rtn_owed_o,
    input  tsy_crd_cnt_t rtn_taken_i,

    // Credits granted by the peer
    output logic          peer_crd_valid_o,
    output tsy_crd_cnt_t  peer_crd_o,
    output logic          peer_init_valid_o,
    output tsy_crd_init_t peer_init_o,
    output logic          peer_up_o,

    // Errors
    output tsy_link_err_t err_o,
    output logic          link_down_req_o,

    // No stored or partial packet held
    output logic rx_empty_o
);

  localparam int unsigned PAIR = MAX_PKT_PER_FLIT;
  localparam int unsigned BANKS = RXB_HDR_BANKS;

  // ===========================================================================
  // Landing buffer
  // ===========================================================================

  logic                                land_valid;
  logic          [         FLIT_W-1:0] land_data;
  tsy_cxs_cntl_t                       land_cntl;
  logic          [CHUNKS_PER_FLIT-1:0] land_chunk_perr;
  logic                                land_cntl_perr;
  logic                                land_valid_q;

  tsy_rxb_landing u_landing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flit_valid_i    (rx_flit_valid_i),
      .flit_data_i     (rx_flit_data_i),
      .flit_cntl_i     (rx_flit_cntl_i),
      .chunk_perr_i    (rx_flit_chunk_perr_i),
      .cntl_perr_i     (rx_flit_cntl_perr_i),
      .out_valid_o     (land_valid),
      .out_data_o      (land_data),
      .out_cntl_o      (land_cntl),
      .out_chunk_perr_o(land_chunk_perr),
      .out_cntl_perr_o (land_cntl_perr),
      .out_valid_q_o   (land_valid_q),
      .slot_free_o     (rx_slot_free_o)
  );

  // ===========================================================================
  // Extraction
  // ===========================================================================

  tsy_rxb_start_t [             PAIR-1:0] ext_start;
  tsy_rxb_end_t   [             PAIR-1:0] ext_end;
  logic           [           LINE_W-1:0] ext_line;
  logic                                   ext_open_valid;
  logic                                   ext_open_start;
  logic                                   ext_kill_open;
  logic                                   ext_busy;
  logic           [LINK_HDR_PARITY_W-1:0] ext_hdr_parity;
  logic                                   ext_cntl_parity;
  logic                                   ext_data_parity;

  tsy_rxb_extract u_extract (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_en_i      (link_en_i),
      .flit_valid_i   (land_valid),
      .flit_data_i    (land_data),
      .flit_cntl_i    (land_cntl),
      .chunk_perr_i   (land_chunk_perr),
      .cntl_perr_i    (land_cntl_perr),
      .start_o        (ext_start),
      .end_o          (ext_end),
      .line_o         (ext_line),
      .open_valid_o   (ext_open_valid),
      .open_start_o   (ext_open_start),
      .kill_open_o    (ext_kill_open),
      .busy_o         (ext_busy),
      .hdr_parity_o   (ext_hdr_parity),
      .cntl_parity_o  (ext_cntl_parity),
      .data_parity_o  (ext_data_parity),
      .link_down_req_o(link_down_req_o)
  );

  // ===========================================================================
  // Commit into the stores
  // ===========================================================================

  logic          [           BANKS-1:0]                    hdr_alloc;
  tsy_hdr_t      [           BANKS-1:0]                    hdr_alloc_data;
  logic          [           BANKS-1:0][   HDR_CHK_W-1:0] hdr_alloc_check;
  logic          [           BANKS-1:0]                    hdr_avail;
  logic          [           BANKS-1:0][RXB_HDR_IDX_W-1:0] hdr_idx;
  logic                                                    line_alloc;
  logic          [          LINE_W-1:0]                    line_alloc_data;
  logic          [      LINE_CHK_W-1:0]                    line_alloc_check;
  logic                                                    line_avail;
  logic          [  RXB_DATA_IDX_W-1:0]                    line_idx;
  logic          [            PAIR-1:0]                    push_valid;
  tsy_cq_e       [            PAIR-1:0]                    push_cq;
  logic          [            PAIR-1:0][       SLOT_W-1:0] push_slot;
  tsy_rxb_meta_t [            PAIR-1:0]                    push_meta;
  logic          [              PAIR:0]                    commit_free_valid;
  logic          [              PAIR:0][       SLOT_W-1:0] commit_free_slot;
  tsy_rxb_owe_t  [         OWE_END-1:0]                    commit_owe;
  logic          [LINK_END_ERROR_W-1:0]                    commit_end_error;

  tsy_rxb_commit u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_en_i        (link_en_i),
      .start_i          (ext_start),
      .end_i            (ext_end),
      .line_i           (ext_line),
      .open_valid_i     (ext_open_valid),
      .open_start_i     (ext_open_start),
      .kill_open_i      (ext_kill_open),
      .hdr_alloc_o      (hdr_alloc),
      .hdr_alloc_data_o (hdr_alloc_data),
      .hdr_alloc_check_o(hdr_alloc_check),
      .hdr_avail_i      (hdr_avail),
      .hdr_idx_i        (hdr_idx),
      .line_alloc_o     (line_alloc),
      .line_alloc_data_o(line_alloc_data),
      .line_avail_i     (line_avail),
      .line_idx_i       (line_idx),
      .push_valid_o     (push_valid),
      .push_cq_o        (push_cq),
      .push_slot_o      (push_slot),
      .push_meta_o      (push_meta),
      .free_valid_o     (commit_free_valid),
      .free_slot_o      (commit_free_slot),
      .owe_o            (commit_owe),
      .peer_crd_valid_o (peer_crd_valid_o),
      .peer_crd_o       (peer_crd_o),
      .peer_init_valid_o(peer_init_valid_o),
      .peer_init_o      (peer_init_o),
      .peer_up_o        (peer_up_o),
      .end_error_o      (commit_end_error)
  );

  // ===========================================================================
  // Header banks and line array
  // ===========================================================================

  logic     [         BANKS-1:0][RXB_HDR_PER_BANK-1:0] hdr_free_mask;
  logic     [         BANKS-1:0]                       hdr_read_en;
  logic     [         BANKS-1:0][   RXB_HDR_IDX_W-1:0] hdr_read_idx;
  tsy_hdr_t [         BANKS-1:0]                       hdr_read_data;
  logic     [         BANKS-1:0]                       hdr_corrected;
  logic     [         BANKS-1:0]                       hdr_uncorrected;
  logic     [         BANKS-1:0]                       hdr_all_free;
  logic     [RXB_DATA_SLOTS-1:0]                       line_free_mask;
  logic                                                unused_line_all_free;
  logic                                                line_read_en;
  logic     [RXB_DATA_IDX_W-1:0]                       line_read_idx;
  logic     [        LINE_W-1:0]                       line_read_data;
  logic                                                line_corrected;
  logic                                                line_uncorrected;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    tsy_rxb_slot_store #(
        .DATA_W(HDR_W),
        .SLOTS (RXB_HDR_PER_BANK)
    ) u_store (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .alloc_i           (hdr_alloc[b]),
        .alloc_data_i      (hdr_alloc_data[b]),
        .alloc_check_i     (hdr_alloc_check[b]),
        .alloc_avail_o     (hdr_avail[b]),
        .alloc_idx_o       (hdr_idx[b]),
        .free_mask_i       (hdr_free_mask[b]),
        .all_free_o        (hdr_all_free[b]),
        .read_en_i         (hdr_read_en[b]),
        .read_idx_i        (hdr_read_idx[b]),
        .read_data_o       (hdr_read_data[b]),
        .read_corrected_o  (hdr_corrected[b]),
        .read_uncorrected_o(hdr_uncorrected[b])
    );
  end

  tsy_secded_enc #(
      .DATA_W(LINE_W)
  ) u_line_enc (
      .data_i (line_alloc_data),
      .check_o(line_alloc_check)
  );

  tsy_rxb_slot_store #(
      .DATA_W(LINE_W),
      .SLOTS (RXB_DATA_SLOTS)
  ) u_line_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (line_alloc),
      .alloc_data_i      (line_alloc_data),
      .alloc_check_i     (line_alloc_check),
      .alloc_avail_o     (line_avail),
      .alloc_idx_o       (line_idx),
      .free_mask_i       (line_free_mask),
      .all_free_o        (unused_line_all_free),
      .read_en_i         (line_read_en),
      .read_idx_i        (line_read_idx),
      .read_data_o       (line_read_data),
      .read_corrected_o  (line_corrected),
      .read_uncorrected_o(line_uncorrected)
  );

  // ===========================================================================
  // Queues and read issue
  // ===========================================================================

  logic          [NUM_CQ-1:0]             head_space;
  logic          [ BANKS-1:0]             issue_valid;
  tsy_cq_e       [ BANKS-1:0]             issue_cq;
  logic          [ BANKS-1:0][SLOT_W-1:0] issue_slot;
  tsy_rxb_meta_t [ BANKS-1:0]             issue_meta;

  tsy_rxb_queues u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid),
      .push_cq_i    (push_cq),
      .push_slot_i  (push_slot),
      .push_meta_i  (push_meta),
      .space_i      (head_space),
      .issue_valid_o(issue_valid),
      .issue_cq_o   (issue_cq),
      .issue_slot_o (issue_slot),
      .issue_meta_o (issue_meta)
  );

  always_comb begin
    line_read_en  = 1'b0;
    line_read_idx = issue_meta[0].line;
    for (int unsigned b = 0; b < BANKS; b++) begin
      hdr_read_en[b]  = issue_valid[b];
      hdr_read_idx[b] = issue_slot[b][RXB_HDR_IDX_W-1:0];
      if (issue_valid[b] && issue_meta[b].has_data) begin
        line_read_en  = 1'b1;
        line_read_idx = issue_meta[b].line;
      end
    end
  end

`ifndef SYNTHESIS
  // Header reads since reset, read by the testbenches' occupancy probes. Each
  // packet is read once, and its head register serves every copy.
  localparam int unsigned READ_COUNT_W = 40;

  logic [READ_COUNT_W-1:0] hdr_read_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_read_count_q <= '0;
    end else begin
      hdr_read_count_q <= hdr_read_count_q + READ_COUNT_W'($countones(hdr_read_en));
    end
  end
`endif

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  logic          [BANKS-1:0]             read_valid_q;
  tsy_cq_e       [BANKS-1:0]             read_cq_q;
  logic          [BANKS-1:0][SLOT_W-1:0] read_slot_q;
  tsy_rxb_meta_t [BANKS-1:0]             read_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_cq_q    <= '{default: CQ_REQ0};
      read_slot_q  <= '0;
      read_meta_q  <= '0;
    end else begin
      read_valid_q <= issue_valid;
      read_cq_q    <= issue_cq;
      read_slot_q  <= issue_slot;
      read_meta_q  <= issue_meta;
    end
  end

  logic          [BANKS-1:0] head_push;
  tsy_rxb_head_t [BANKS-1:0] head_entry;
  logic          [BANKS-1:0] read_drop;
  logic          [BANKS-1:0] read_line;

  // An uncorrectable header drops the packet; an uncorrectable line poisons it
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      read_line[b]              = read_valid_q[b] && read_meta_q[b].has_data;
      read_drop[b]              = read_valid_q[b] && hdr_uncorrected[b];
      head_push[b]              = read_valid_q[b] && !hdr_uncorrected[b];
      head_entry[b].slot        = read_slot_q[b];
      head_entry[b].meta        = read_meta_q[b];
      head_entry[b].meta.poison = read_meta_q[b].poison || (read_line[b] && line_uncorrected);
      head_entry[b].hdr         = hdr_read_data[b];
    end
  end

  // ===========================================================================
  // Heads
  // ===========================================================================

  logic          [NUM_CQ-1:0]             pop_valid;
  logic          [NUM_CQ-1:0][SLOT_W-1:0] pop_slot;
  tsy_rxb_meta_t [NUM_CQ-1:0]             pop_meta;

  tsy_rxb_heads u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_valid_i(read_valid_q),
      .read_cq_i   (read_cq_q),
      .push_valid_i(head_push),
      .push_entry_i(head_entry),
      .push_line_i (line_read_data),
      .space_o     (head_space),
      .pkt_valid_o (pkt_valid_o),
      .pkt_o       (pkt_o),
      .pkt_pop_i   (pkt_pop_i),
      .pop_valid_o (pop_valid),
      .pop_slot_o  (pop_slot),
      .pop_meta_o  (pop_meta)
  );

  // ===========================================================================
  // Released slots and owed credits
  // ===========================================================================

  tsy_rxb_owe_t [OWE_EVENTS-1:0] owe;

  always_comb begin
    hdr_free_mask  = '0;
    line_free_mask = '0;
    owe            = '0;

    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      if (pop_valid[q]) begin
        hdr_free_mask[pop_slot[q][SLOT_W-1]][pop_slot[q][RXB_HDR_IDX_W-1:0]] = 1'b1;
        if (pop_meta[q].has_data) begin
          line_free_mask[pop_meta[q].line] = 1'b1;
        end
      end
      owe[q] = '{
          valid: pop_valid[q],
          cq: tsy_cq_e'(q),
          bank: pop_slot[q][SLOT_W-1],
          has_data: pop_meta[q].has_data
      };
    end

    for (int unsigned i = 0; i <= PAIR; i++) begin
      if (commit_free_valid[i]) begin
        hdr_free_mask[commit_free_slot[i][SLOT_W-1]][commit_free_slot[i][RXB_HDR_IDX_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned j = 0; j < OWE_END; j++) begin
      owe[OWE_POP+j] = commit_owe[j];
    end

    for (int unsigned b = 0; b < BANKS; b++) begin
      if (read_drop[b]) begin
        hdr_free_mask[b][read_slot_q[b][RXB_HDR_IDX_W-1:0]] = 1'b1;
        if (read_meta_q[b].has_data) begin
          line_free_mask[read_meta_q[b].line] = 1'b1;
        end
      end
      owe[OWE_POP+OWE_END+b] = '{
          valid: read_drop[b],
          cq: read_cq_q[b],
          bank: 1'(b),
          has_data: read_meta_q[b].has_data
      };
    end
  end

  tsy_rxb_credits u_credits (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_en_i(link_en_i),
      .owe_i    (owe),
      .owed_o   (rtn_owed_o),
      .taken_i  (rtn_taken_i)
  );

  // ===========================================================================
  // Empty
  // ===========================================================================

  // Every stored packet and every partial one holds a header slot, and a line
  // slot is only taken together with a header slot
  assign rx_empty_o = !land_valid_q && !ext_busy && (hdr_all_free == '1);

  // ===========================================================================
  // Error pulses
  // ===========================================================================

  tsy_link_err_t err_d;

  always_comb begin
    err_d = '0;
    err_d.hdr_parity = ext_hdr_parity;
    err_d.cntl_parity = ext_cntl_parity;
    err_d.data_parity = ext_data_parity;
    err_d.end_error = commit_end_error;
    err_d.ecc_corrected = LINK_ECC_CORR_W'($countones(read_valid_q & hdr_corrected)) +
        LINK_ECC_CORR_W'((read_line != '0) && line_corrected);
    err_d.ecc_uncorrected = LINK_ECC_UNCORR_W'($countones(read_drop));
    err_d.ecc_line_uncorrected = (read_line != '0) && line_uncorrected;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= err_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_KNOWN(a_valid_known, pkt_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_owed_known, rtn_owed_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pop_known, pkt_pop_i != '0, !$isunknown(pkt_pop_i), clk_i, rst_ni)
  `TSY_ASSERT(a_one_line_pair, !(read_line[0] && read_line[1]), clk_i, rst_ni)
  `TSY_ASSERT(a_err_bound, link_err_bounded(err_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_empty_no_head, rx_empty_o, pkt_valid_o == '0, clk_i, rst_ni)

endmodule
