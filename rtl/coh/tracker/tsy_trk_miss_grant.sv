// =============================================================================
// tsy_trk_miss_grant.sv : grants, yielded owner tokens and line buffers
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_grant
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
#(
    localparam int unsigned N     = TRK_MISS_ENTRIES,
    localparam int unsigned IDX_W = TRK_MISS_IDX_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Entries
    input  logic           [N-1:0]                  want_grant_i,
    input  tsy_trk_grant_t [N-1:0]                  grant_i,
    input  logic           [N-1:0][LINE_ADDR_W-1:0] addr_i,
    output logic           [N-1:0]                  grant_take_o,

    // Line buffer writes
    input logic              line_write_i,
    input logic [ IDX_W-1:0] line_write_entry_i,
    input logic [LINE_W-1:0] line_write_data_i,

    // Completions of the write-back slots
    input  logic           copy_rsp_valid_i,
    output logic           copy_rsp_ready_o,
    input  tsy_mesh_crsp_t copy_rsp_i,

    // Answers to the clusters
    output logic           data_valid_o,
    input  logic           data_ready_i,
    output tsy_mesh_cdat_t data_o,

    output logic           rsp_valid_o,
    input  logic           rsp_ready_i,
    output tsy_mesh_crsp_t rsp_o,

    // Owner tokens given back on a yield
    output logic     yield_wb_valid_o,
    input  logic     yield_wb_ready_i,
    output tsy_pkt_t yield_wb_o
);

  localparam int unsigned CRSP_W = $bits(tsy_mesh_crsp_t);
  localparam int unsigned GRANT_W = $bits(tsy_trk_grant_t);
  localparam int unsigned PAYLOAD_W = GRANT_W + LINE_ADDR_W;

  // ===========================================================================
  // Line buffers
  // ===========================================================================

  localparam int unsigned LINE_COLUMN_W = 64;
  localparam int unsigned LINE_COLUMNS = LINE_W / LINE_COLUMN_W;

  logic              line_read;
  logic [ IDX_W-1:0] line_read_entry;
  logic [LINE_W-1:0] line_read_data;

  // One RAM a 64-bit column, so that the bank select of each column stays
  // beside its own macros instead of one select driving all 512 bits
  for (genvar c = 0; c < LINE_COLUMNS; c++) begin : g_line_column
    tsy_ram_1r1w #(
        .WIDTH(LINE_COLUMN_W),
        .DEPTH(N)
    ) u_line_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_en_i  (line_write_i),
        .write_addr_i(line_write_entry_i),
        .write_data_i(line_write_data_i[c*LINE_COLUMN_W+:LINE_COLUMN_W]),
        .read_en_i   (line_read),
        .read_addr_i (line_read_entry),
        .read_data_o (line_read_data[c*LINE_COLUMN_W+:LINE_COLUMN_W])
    );
  end

  // ===========================================================================
  // Pick and output register
  // ===========================================================================

  logic           [          N-1:0][PAYLOAD_W-1:0] grant_payload;
  logic                                            grant_sel_valid;
  logic           [      IDX_W-1:0]                grant_sel_idx;
  logic           [  PAYLOAD_W-1:0]                grant_sel_payload;
  logic                                            grant_sel_advance;
  logic                                            grant_out_valid_q;
  tsy_trk_grant_t                                  grant_out_q;
  logic           [LINE_ADDR_W-1:0]                grant_addr_q;
  logic           [      IDX_W-1:0]                grant_entry_q;
  logic                                            grant_out_taken;
  logic           [            1:0]                rsp_in_valid;
  logic           [            1:0]                rsp_in_ready;
  logic           [            1:0][   CRSP_W-1:0] rsp_in;
  tsy_mesh_crsp_t                                  rsp_entry;

  for (genvar e = 0; e < N; e++) begin : g_payload
    assign grant_payload[e] = {grant_i[e], addr_i[e]};
  end

  // The grant and line of the picked entry come from registers of its group,
  // so no select spans all entries
  tsy_trk_miss_prepick #(
      .N(N),
      .W(PAYLOAD_W)
  ) u_grant_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_grant_i),
      .payload_i    (grant_payload),
      .take_o       (grant_take_o),
      .sel_valid_o  (grant_sel_valid),
      .sel_idx_o    (grant_sel_idx),
      .sel_payload_o(grant_sel_payload),
      .sel_take_i   (grant_sel_advance)
  );

  // An owner token given back on a yield leaves on CLS_WB with the line
  always_comb begin
    if (grant_out_q.writeback) begin
      grant_out_taken = grant_out_valid_q && yield_wb_ready_i;
    end else if (grant_out_q.with_data) begin
      grant_out_taken = grant_out_valid_q && data_ready_i;
    end else begin
      grant_out_taken = grant_out_valid_q && rsp_in_ready[0];
    end
  end

  assign grant_sel_advance = grant_sel_valid && (!grant_out_valid_q || grant_out_taken);
  assign line_read         = grant_sel_advance;
  assign line_read_entry   = grant_sel_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_out_valid_q <= 1'b0;
    end else if (grant_sel_advance) begin
      grant_out_valid_q <= 1'b1;
    end else if (grant_out_taken) begin
      grant_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_sel_advance) begin
      grant_out_q   <= tsy_trk_grant_t'(grant_sel_payload[PAYLOAD_W-1:LINE_ADDR_W]);
      grant_addr_q  <= grant_sel_payload[LINE_ADDR_W-1:0];
      grant_entry_q <= grant_sel_idx;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign yield_wb_valid_o = grant_out_valid_q && grant_out_q.writeback;
  assign yield_wb_o = tokens_pkt(
      CLS_WB,
      socket_id_i,
      home_of(
          grant_addr_q, home_lsb_i
      ),
      TAG_W'(grant_entry_q),
      grant_addr_q,
      TOKEN_W'(1),
      1'b1,
      grant_out_q.dirty,
      grant_out_q.poison,
      1'b1,
      line_read_data
  );

  assign data_valid_o = grant_out_valid_q && grant_out_q.with_data && !grant_out_q.writeback;
  assign data_o.cluster = grant_out_q.cluster;
  assign data_o.txn = grant_out_q.txn;
  assign data_o.state = grant_out_q.state;
  assign data_o.dirty = grant_out_q.dirty;
  assign data_o.poison = grant_out_q.poison;
  assign data_o.data = grant_out_q.fenced ? '0 : line_read_data;

  always_comb begin
    rsp_entry.cluster = grant_out_q.cluster;
    rsp_entry.txn     = grant_out_q.txn;
    rsp_entry.opcode  = MRSP_COMP;
    rsp_entry.state   = grant_out_q.state;
    rsp_entry.dirty   = grant_out_q.dirty;
  end

  assign rsp_in_valid     = {copy_rsp_valid_i, grant_out_valid_q && !grant_out_q.with_data};
  assign rsp_in           = {copy_rsp_i, rsp_entry};
  assign copy_rsp_ready_o = rsp_in_ready[1];

  tsy_trk_miss_merge #(
      .WIDTH(CRSP_W)
  ) u_rsp_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_in_valid),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_data_hold, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_yield_wb_hold, yield_wb_valid_o && !yield_wb_ready_i |=> yield_wb_valid_o && $stable
                               (yield_wb_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_wb_error_free, yield_wb_valid_o,
                 grant_out_q.with_data && !grant_out_q.fenced, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_fenced_poison, grant_out_valid_q && grant_out_q.fenced,
                 grant_out_q.with_data && grant_out_q.poison, clk_i, rst_ni)
  `TSY_COVER(c_yield_home, yield_wb_valid_o && yield_wb_ready_i, clk_i, rst_ni)

endmodule
