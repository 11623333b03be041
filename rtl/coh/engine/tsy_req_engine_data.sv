// =============================================================================
// tsy_req_engine_data.sv : line buffer, data stage and cancels
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_data
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                run_i,
    input logic [SOCKET_W-1:0] socket_id_i,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    // Entries with a packet to send, and the one taken
    input  logic [RQE_ENTRIES-1:0] data_request_i,
    output logic [RQE_ENTRIES-1:0] data_taken_o,
    output logic [RQE_ENTRIES-1:0] data_held_o,

    // Line buffer write
    input logic                 buffer_write_i,
    input logic [RQE_IDX_W-1:0] buffer_index_i,
    input logic [   LINE_W-1:0] buffer_data_i,

    // Router injection of responses and write data to the local home
    output logic     inject_rsp_valid_o,
    input  logic     inject_rsp_ready_i,
    output tsy_pkt_t inject_rsp_o,

    output logic            write_data_valid_o,
    input  logic            write_data_ready_i,
    output tsy_mesh_ewdat_t write_data_o,

    // Cancels from home-snoop trackers, and the one that applies
    input  logic                            cancel_valid_i,
    output logic                            cancel_ready_o,
    input  tsy_rqe_cancel_t                 cancel_i,
    output logic                            cancel_apply_o,
    output logic            [RQE_IDX_W-1:0] cancel_entry_o
);

  logic                            cancel_valid_q;
  tsy_rqe_cancel_t                 cancel_q;

  // ===========================================================================
  // Line buffer and the data stage
  // ===========================================================================

  logic            [   LINE_W-1:0] buffer_read_data;

  logic                            data_valid;
  logic                            data_ready;
  logic            [RQE_IDX_W-1:0] data_index;
  logic            [RQE_IDX_W-1:0] data_read;
  logic                            data_load;
  logic            [RQE_IDX_W-1:0] data_load_index;
  logic                            data_write;

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_data_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (data_request_i),
      .valid_o     (data_valid),
      .ready_i     (data_ready),
      .index_o     (data_index),
      .held_o      (data_held_o),
      .load_o      (data_load),
      .load_index_o(data_load_index),
      .taken_o     (data_taken_o)
  );

  assign data_read = entry_held(data_index);

  // The read is issued as an entry is loaded, and the buffer output holds
  // until the next load, so the line stays valid while the stream waits.
  tsy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RQE_ENTRIES)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (buffer_write_i),
      .write_addr_i(buffer_index_i),
      .write_data_i(buffer_data_i),
      .read_en_i   (data_load),
      .read_addr_i (data_load_index),
      .read_data_o (buffer_read_data)
  );

  // The stream is chosen by the held entry's state, gathered by its mask
  logic [RQE_ENTRIES-1:0] in_write_data;

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_write_data
    assign in_write_data[e] = (state_i[e] == RQE_WDATA_REQ);
  end

  assign data_write         = ((data_held_o & in_write_data) != '0);
  assign data_ready         = data_write ? write_data_ready_i : inject_rsp_ready_i;
  assign inject_rsp_valid_o = data_valid && !data_write;
  assign write_data_valid_o = data_valid && data_write;

  always_comb begin
    inject_rsp_o = tokens_pkt(
      CLS_RSP,
      socket_id_i,
      entry_i[data_read].src,
      entry_i[data_read].tag,
      entry_i[data_read].addr,
      entry_i[data_read].plan.tokens,
      entry_i[data_read].plan.owner,
      entry_i[data_read].plan.owner && entry_i[data_read].dirty,
      entry_i[data_read].plan.with_data && entry_i[data_read].poison,
      entry_i[data_read].plan.with_data,
      buffer_read_data
    );
  end

  always_comb begin
    write_data_o        = '0;
    write_data_o.entry  = data_index;
    write_data_o.dirty  = entry_i[data_read].dirty;
    write_data_o.poison = entry_i[data_read].poison;
    write_data_o.data   = buffer_read_data;
  end

  // ===========================================================================
  // Cancels from home-snoop trackers
  // ===========================================================================

  logic           [RQE_IDX_W-1:0] cancel_read;
  tsy_rqe_state_e                 cancel_state;
  logic                           cancel_open;
  logic                           cancel_sending;

  assign cancel_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_valid_q <= 1'b0;
    end else begin
      cancel_valid_q <= cancel_valid_i && run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cancel_valid_i) begin
      cancel_q <= cancel_i;
    end
  end

  assign cancel_read  = entry_held(cancel_q.entry);
  assign cancel_state = state_i[cancel_read];

  // Tokens held in the data stage count as sent
  assign cancel_sending = (data_valid && (data_index == cancel_q.entry))
                          || (data_load && (data_load_index == cancel_q.entry));

  always_comb begin
    unique case (cancel_state)
      RQE_ACQ_WAIT, RQE_READ_REQ, RQE_READ_WAIT, RQE_ACK_REQ: begin
        cancel_open = 1'b1;
      end
      RQE_SEND_REQ: begin
        cancel_open = !cancel_sending;
      end
      default: begin
        cancel_open = 1'b0;
      end
    endcase
  end

  // Forwarding entries serve another socket's persistent request, and the
  // home snoop is retried instead
  assign cancel_apply_o = cancel_valid_q && cancel_open && entry_i[cancel_read].local_line
                        && !entry_i[cancel_read].forward
                        && (entry_i[cancel_read].addr == cancel_q.addr)
                        && (32'(cancel_q.entry) < RQE_ENTRIES);

  assign cancel_entry_o = cancel_q.entry;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `TSY_ASSERT_IF(a_cancel_entry_range, cancel_valid_i, 32'(cancel_i.entry) < RQE_ENTRIES, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_tokens_sent, inject_rsp_valid_o,
                 (inject_rsp_o.hdr.tokens != '0) && (32'(inject_rsp_o.hdr.tokens) <= NUM_TOKENS),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_owner_with_data, inject_rsp_valid_o && inject_rsp_o.hdr.owner,
                 inject_rsp_o.hdr.has_data, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_write_data_hold, write_data_valid_o && !write_data_ready_i,
                 ##1 write_data_valid_o && $stable(write_data_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_inject_hold, inject_rsp_valid_o && !inject_rsp_ready_i,
                 ##1 inject_rsp_valid_o && $stable(inject_rsp_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_inject_known, inject_rsp_valid_o, !$isunknown(inject_rsp_o.hdr), clk_i, rst_ni)

endmodule
