// =============================================================================
// tsy_trk_home_out.sv : home path line buffers and output queues
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_out
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,

    // Entry side
    input  logic                 [HOME_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_hf_valid_i,
    input  tsy_tag_op_e          [HOME_ENTRIES-1:0]                  entry_hf_op_i,
    input  tsy_hf_fields_t       [HOME_ENTRIES-1:0]                  entry_hf_fields_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_answer_valid_i,
    input  tsy_trk_home_answer_e [HOME_ENTRIES-1:0]                  entry_answer_kind_i,
    input  logic                 [HOME_ENTRIES-1:0][   TXN_ID_W-1:0] entry_answer_txn_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_data_valid_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_data_write_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_data_poison_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_bcast_valid_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_bcast_write_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_bcast_resend_i,
    input  logic                 [HOME_ENTRIES-1:0]                  entry_cancel_valid_i,
    input  logic                 [HOME_ENTRIES-1:0][  RQE_IDX_W-1:0] entry_cancel_entry_i,

    output logic [HOME_ENTRIES-1:0] hf_grant_o,
    output logic [HOME_ENTRIES-1:0] answer_grant_o,
    output logic [HOME_ENTRIES-1:0] data_grant_o,
    output logic [HOME_ENTRIES-1:0] bcast_grant_o,
    output logic [HOME_ENTRIES-1:0] cancel_grant_o,

    // Snoop retried without an entry
    input  logic                refuse_i,
    input  logic [TXN_ID_W-1:0] refuse_txn_i,
    output logic                refuse_push_o,

    // Lines that arrive with tokens
    input logic                  line_write_i,
    input logic [HOME_IDX_W-1:0] line_row_i,
    input logic [    LINE_W-1:0] line_data_i,

    // Unit ports
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,

    output logic           home_rsp_valid_o,
    input  logic           home_rsp_ready_i,
    output tsy_mesh_hrsp_t home_rsp_o,

    output logic           home_data_valid_o,
    input  logic           home_data_ready_i,
    output tsy_mesh_hdat_t home_data_o,

    output logic            home_write_valid_o,
    input  logic            home_write_ready_i,
    output tsy_home_write_t home_write_o,

    output logic     inject_req_valid_o,
    input  logic     inject_req_ready_i,
    output tsy_pkt_t inject_req_o,

    output logic            cancel_valid_o,
    input  logic            cancel_ready_i,
    output tsy_rqe_cancel_t cancel_o,

    // Broadcast sent again, and nothing held
    output logic resend_o,
    output logic idle_o
);

  localparam int unsigned N = HOME_ENTRIES;
  localparam int unsigned QCNT_W = $clog2(HOME_QUEUE_DEPTH + 1);
  localparam int unsigned ROOM_W = QCNT_W + 1;
  localparam int unsigned HF_REQ_W = $bits(tsy_hf_req_t);
  localparam int unsigned HRSP_W = $bits(tsy_mesh_hrsp_t);
  localparam int unsigned HDAT_W = $bits(tsy_mesh_hdat_t);
  localparam int unsigned HWRITE_W = $bits(tsy_home_write_t);
  localparam int unsigned BCAST_W = $bits(tsy_trk_home_bcast_t);
  localparam int unsigned CANCEL_W = $bits(tsy_rqe_cancel_t);
  // ===========================================================================
  // Line buffers
  // ===========================================================================

  logic                  read_en;
  logic [HOME_IDX_W-1:0] read_row;
  logic [    LINE_W-1:0] read_data;

  tsy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(N)
  ) u_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (line_write_i),
      .write_addr_i(line_row_i),
      .write_data_i(line_data_i),
      .read_en_i   (read_en),
      .read_addr_i (read_row),
      .read_data_o (read_data)
  );

  // ===========================================================================
  // Home filter requests
  // ===========================================================================

  logic        [         N-1:0] hf_pick;
  logic        [HOME_IDX_W-1:0] hf_pick_idx;
  logic                         hf_pick_valid;
  logic                         hf_push_ready;
  logic                         hf_push;
  tsy_hf_req_t                  hf_push_data;

  tsy_rr_arb #(
      .N(N)
  ) u_hf_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_hf_valid_i),
      .advance_i  (hf_push),
      .gnt_o      (hf_pick),
      .gnt_idx_o  (hf_pick_idx),
      .gnt_valid_o(hf_pick_valid)
  );

  assign hf_push  = hf_pick_valid && hf_push_ready;
  assign hf_grant_o = hf_push ? hf_pick : '0;

  always_comb begin
    hf_push_data             = '0;
    hf_push_data.op          = entry_hf_op_i[hf_pick_idx];
    hf_push_data.addr        = entry_addr_i[hf_pick_idx];
    hf_push_data.id          = TAG_ID_W'(TRK_HOME_BASE) + TAG_ID_W'(hf_pick_idx);
    hf_push_data.agent.kind  = AGK_TRACKER;
    hf_push_data.agent.index = AGENT_IDX_W'(TRK_HOME_BASE) + AGENT_IDX_W'(hf_pick_idx);
    hf_push_data.fields      = entry_hf_fields_i[hf_pick_idx];
  end

  logic [QCNT_W-1:0] hf_count;

  tsy_fifo #(
      .WIDTH(HF_REQ_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_hf_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hf_push),
      .push_ready_o(hf_push_ready),
      .push_data_i (hf_push_data),
      .pop_valid_o (hf_req_valid_o),
      .pop_ready_i (hf_req_ready_i),
      .pop_data_o  (hf_req_o),
      .count_o     (hf_count)
  );

  // ===========================================================================
  // Answers without data
  // ===========================================================================

  logic           [         N-1:0] answer_pick;
  logic           [HOME_IDX_W-1:0] answer_pick_idx;
  logic                            answer_pick_valid;
  logic                            answer_push_ready;
  logic                            answer_push;
  tsy_mesh_hrsp_t                  answer_push_data;

  tsy_rr_arb #(
      .N(N)
  ) u_answer_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_answer_valid_i),
      .advance_i  (answer_push && !refuse_push_o),
      .gnt_o      (answer_pick),
      .gnt_idx_o  (answer_pick_idx),
      .gnt_valid_o(answer_pick_valid)
  );

  // Refused snoops take the answer queue when no entry answers
  assign refuse_push_o  = refuse_i && answer_push_ready && !answer_pick_valid;
  assign answer_push  = (answer_pick_valid && answer_push_ready) || refuse_push_o;
  assign answer_grant_o = (answer_pick_valid && answer_push_ready) ? answer_pick : '0;

  always_comb begin
    answer_push_data       = '0;
    answer_push_data.txn   = refuse_push_o ? refuse_txn_i : entry_answer_txn_i[answer_pick_idx];
    answer_push_data.dirty = 1'b0;
    unique case (refuse_push_o ? ANS_RETRY : entry_answer_kind_i[answer_pick_idx])
      ANS_SHARED: begin
        answer_push_data.opcode = MRSP_SNP_RESP;
        answer_push_data.state  = MST_SC;
      end
      ANS_UNIQUE: begin
        answer_push_data.opcode = MRSP_SNP_RESP;
        answer_push_data.state  = MST_UC;
      end
      default: begin
        answer_push_data.opcode = MRSP_RETRY;
        answer_push_data.state  = MST_I;
      end
    endcase
  end

  logic [QCNT_W-1:0] answer_count;

  tsy_fifo #(
      .WIDTH(HRSP_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_answer_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(answer_push),
      .push_ready_o(answer_push_ready),
      .push_data_i (answer_push_data),
      .pop_valid_o (home_rsp_valid_o),
      .pop_ready_i (home_rsp_ready_i),
      .pop_data_o  (home_rsp_o),
      .count_o     (answer_count)
  );

  // ===========================================================================
  // Line buffer reads: answers with data and home writes
  // ===========================================================================

  logic                            read_valid_q;
  tsy_trk_home_read_t              read_q;
  tsy_trk_home_read_t              read_d;
  logic               [QCNT_W-1:0] home_data_count;
  logic               [QCNT_W-1:0] home_write_count;
  logic                            home_data_room;
  logic                            home_write_room;

  // Room is counted with the read in flight, so a read never waits for it
  assign home_data_room  = (ROOM_W'(home_data_count) + ROOM_W'(read_valid_q && !read_q.write))
                           < ROOM_W'(HOME_QUEUE_DEPTH);
  assign home_write_room = (ROOM_W'(home_write_count) + ROOM_W'(read_valid_q && read_q.write))
                           < ROOM_W'(HOME_QUEUE_DEPTH);

  logic [         N-1:0] data_request;
  logic [         N-1:0] data_pick;
  logic [HOME_IDX_W-1:0] data_pick_idx;
  logic                  data_pick_valid;

  for (genvar i = 0; i < N; i++) begin : g_data_request
    assign data_request[i] = entry_data_valid_i[i]
                             && (entry_data_write_i[i] ? home_write_room : home_data_room);
  end

  tsy_rr_arb #(
      .N(N)
  ) u_data_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (data_request),
      .advance_i  (read_en),
      .gnt_o      (data_pick),
      .gnt_idx_o  (data_pick_idx),
      .gnt_valid_o(data_pick_valid)
  );

  assign read_en    = data_pick_valid;
  assign read_row   = data_pick_idx;
  assign data_grant_o = read_en ? data_pick : '0;

  always_comb begin
    read_d = '0;
    read_d.write = entry_data_write_i[data_pick_idx];
    read_d.zero   = !entry_data_write_i[data_pick_idx]
                    && (entry_answer_kind_i[data_pick_idx] == ANS_POISON);
    read_d.poison = entry_data_poison_i[data_pick_idx];
    read_d.entry = data_pick_idx;
    read_d.txn = entry_answer_txn_i[data_pick_idx];
    read_d.addr = entry_addr_i[data_pick_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
    end else begin
      read_valid_q <= read_en;
      if (read_en) begin
        read_q <= read_d;
      end
    end
  end

  // Line read lands one cycle later
  tsy_mesh_hdat_t  home_data_push;
  tsy_home_write_t home_write_push;
  logic            home_data_push_ready;
  logic            home_write_push_ready;

  always_comb begin
    home_data_push         = '0;
    home_data_push.txn     = read_q.txn;
    home_data_push.state   = MST_SC;
    home_data_push.dirty   = 1'b0;
    home_data_push.poison  = read_q.poison;
    home_data_push.data    = read_q.zero ? '0 : read_data;

    home_write_push        = '0;
    home_write_push.entry  = TRK_IDX_W'(TRK_HOME_BASE) + TRK_IDX_W'(read_q.entry);
    home_write_push.addr   = read_q.addr;
    home_write_push.poison = read_q.poison;
    home_write_push.data   = read_data;
  end

  tsy_fifo #(
      .WIDTH(HDAT_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_home_data_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_valid_q && !read_q.write),
      .push_ready_o(home_data_push_ready),
      .push_data_i (home_data_push),
      .pop_valid_o (home_data_valid_o),
      .pop_ready_i (home_data_ready_i),
      .pop_data_o  (home_data_o),
      .count_o     (home_data_count)
  );

  tsy_fifo #(
      .WIDTH(HWRITE_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_home_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_valid_q && read_q.write),
      .push_ready_o(home_write_push_ready),
      .push_data_i (home_write_push),
      .pop_valid_o (home_write_valid_o),
      .pop_ready_i (home_write_ready_i),
      .pop_data_o  (home_write_o),
      .count_o     (home_write_count)
  );

  // ===========================================================================
  // Broadcasts
  // ===========================================================================

  logic                [         N-1:0] bcast_pick;
  logic                [HOME_IDX_W-1:0] bcast_pick_idx;
  logic                                 bcast_pick_valid;
  logic                                 bcast_push_ready;
  logic                                 bcast_push;
  tsy_trk_home_bcast_t                  bcast_push_data;
  tsy_trk_home_bcast_t                  bcast_head;
  logic                [    QCNT_W-1:0] bcast_count;

  tsy_rr_arb #(
      .N(N)
  ) u_bcast_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_bcast_valid_i),
      .advance_i  (bcast_push),
      .gnt_o      (bcast_pick),
      .gnt_idx_o  (bcast_pick_idx),
      .gnt_valid_o(bcast_pick_valid)
  );

  assign bcast_push = bcast_pick_valid && bcast_push_ready;
  assign bcast_grant_o = bcast_push ? bcast_pick : '0;

  assign bcast_push_data.write = entry_bcast_write_i[bcast_pick_idx];
  assign bcast_push_data.entry = bcast_pick_idx;
  assign bcast_push_data.addr = entry_addr_i[bcast_pick_idx];

  tsy_fifo #(
      .WIDTH(BCAST_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_bcast_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(bcast_push),
      .push_ready_o(bcast_push_ready),
      .push_data_i (bcast_push_data),
      .pop_valid_o (inject_req_valid_o),
      .pop_ready_i (inject_req_ready_i),
      .pop_data_o  (bcast_head),
      .count_o     (bcast_count)
  );

  assign inject_req_o = request_pkt(
      bcast_head.write,
      socket_id_i,
      TAG_W'(TRK_HOME_BASE) + TAG_W'(bcast_head.entry),
      bcast_head.addr
  );

  // ===========================================================================
  // Cancels of request-engine entries
  // ===========================================================================

  logic            [         N-1:0] cancel_pick;
  logic            [HOME_IDX_W-1:0] cancel_pick_idx;
  logic                             cancel_pick_valid;
  logic                             cancel_push_ready;
  logic                             cancel_push;
  tsy_rqe_cancel_t                  cancel_push_data;
  logic            [    QCNT_W-1:0] cancel_count;

  tsy_rr_arb #(
      .N(N)
  ) u_cancel_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_cancel_valid_i),
      .advance_i  (cancel_push),
      .gnt_o      (cancel_pick),
      .gnt_idx_o  (cancel_pick_idx),
      .gnt_valid_o(cancel_pick_valid)
  );

  assign cancel_push = cancel_pick_valid && cancel_push_ready;
  assign cancel_grant_o = cancel_push ? cancel_pick : '0;

  assign cancel_push_data.entry = entry_cancel_entry_i[cancel_pick_idx];
  assign cancel_push_data.addr = entry_addr_i[cancel_pick_idx];

  tsy_fifo #(
      .WIDTH(CANCEL_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_cancel_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cancel_push),
      .push_ready_o(cancel_push_ready),
      .push_data_i (cancel_push_data),
      .pop_valid_o (cancel_valid_o),
      .pop_ready_i (cancel_ready_i),
      .pop_data_o  (cancel_o),
      .count_o     (cancel_count)
  );

  // ===========================================================================
  // Pulses and idle
  // ===========================================================================

  assign resend_o = bcast_push && entry_bcast_resend_i[bcast_pick_idx];
  assign idle_o   = (hf_count == '0) && (answer_count == '0) && !read_valid_q
                    && (home_data_count == '0) && (home_write_count == '0)
                    && (bcast_count == '0) && (cancel_count == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_home_data_room, read_valid_q && !read_q.write, home_data_push_ready, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_home_write_room, read_valid_q && read_q.write, home_write_push_ready, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_refuse_alone, refuse_push_o, answer_grant_o == '0, clk_i, rst_ni)

  `TSY_COVER(c_cancel, cancel_push, clk_i, rst_ni)
  `TSY_COVER(c_home_write, read_valid_q && read_q.write, clk_i, rst_ni)
  `TSY_COVER(c_data_answer, read_valid_q && !read_q.write, clk_i, rst_ni)

endmodule
