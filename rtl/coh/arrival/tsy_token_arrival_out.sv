// =============================================================================
// tsy_token_arrival_out.sv : slot store reads onto the outgoing streams
// =============================================================================

`include "tsy_assert.svh"

module tsy_token_arrival_out
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_token_arrival_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Remote packets after the token cache lookup
    input  logic             remote_valid_i,
    output logic             remote_ready_o,
    input  tsy_arr_deliver_t remote_i,

    // Local packets for a home-snoop tracker
    input  logic             local_valid_i,
    output logic             local_ready_o,
    input  tsy_arr_deliver_t local_i,

    // Write data of a write buffer
    input  logic          fill_valid_i,
    output logic          fill_ready_o,
    input  tsy_arr_fill_t fill_i,

    // Slot store read port, data one cycle after the enable
    output logic                      read_en_o,
    output logic     [ARR_SLOT_W-1:0] read_slot_o,
    input  tsy_pkt_t                  read_data_i,

    output logic                  free_valid_o,
    output logic [ARR_SLOT_W-1:0] free_slot_o,

    output logic            tokens_valid_o,
    input  logic            tokens_ready_i,
    output tsy_trk_tokens_t tokens_o,

    output logic     inject_wb_valid_o,
    input  logic     inject_wb_ready_i,
    output tsy_pkt_t inject_wb_o,

    output logic            filter_write_data_valid_o,
    input  logic            filter_write_data_ready_i,
    output tsy_mesh_fwdat_t filter_write_data_o,

    output logic idle_o
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_REMOTE = 0;
  localparam int unsigned SOURCE_LOCAL = 1;
  localparam int unsigned SOURCE_FILL = 2;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned COUNT_W = $clog2(ARR_OUT_DEPTH + 1);
  localparam int unsigned DEST_SPAN = 2 ** $bits(tsy_arr_dest_e);

  tsy_arr_dest_e   [      SOURCES-1:0]              source_dest;
  logic            [      SOURCES-1:0]              source_valid;
  logic            [      SOURCES-1:0]              source_req;
  logic            [    DEST_SPAN-1:0]              space;
  logic            [ ARR_NUM_DEST-1:0][COUNT_W-1:0] count;

  logic            [      SOURCES-1:0]              grant;
  logic            [     SOURCE_W-1:0]              grant_idx;
  logic                                             grant_valid;

  logic                                             land_valid_q;
  tsy_arr_dest_e                                    land_dest_q;
  logic            [    TRK_IDX_W-1:0]              land_entry_q;
  logic            [FILTER_WBUF_W-1:0]              land_wbuf_q;
  logic            [    TRK_IDX_W-1:0]              read_entry;
  tsy_arr_dest_e                                    read_dest;

  logic            [ ARR_NUM_DEST-1:0]              push;
  logic            [ ARR_NUM_DEST-1:0]              push_ready;
  tsy_trk_tokens_t                                  tokens_in;
  tsy_pkt_t                                         home_in;
  tsy_mesh_fwdat_t                                  write_in;
  logic                                             unused_local_tracker;

  // ===========================================================================
  // Read arbitration
  // ===========================================================================

  assign source_valid[SOURCE_REMOTE] = remote_valid_i;
  assign source_valid[SOURCE_LOCAL]  = local_valid_i;
  assign source_valid[SOURCE_FILL]   = fill_valid_i;
  assign source_dest[SOURCE_REMOTE]  = remote_i.tracker ? DEST_TRACKER : DEST_HOME;
  assign source_dest[SOURCE_LOCAL]   = DEST_TRACKER;
  assign source_dest[SOURCE_FILL]    = DEST_FILTER;

  // Room counts the read that lands this cycle
  for (genvar d = 0; d < DEST_SPAN; d++) begin : g_space
    if (d < ARR_NUM_DEST) begin : g_dest
      assign space[d] = (32'(count[d]) + 32'(land_valid_q && (land_dest_q == tsy_arr_dest_e'(d))))
                        < ARR_OUT_DEPTH;
    end else begin : g_none
      assign space[d] = 1'b0;
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_req
    assign source_req[s] = source_valid[s] && space[source_dest[s]];
  end

  tsy_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_req),
      .advance_i  (grant_valid),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  // Every local delivery goes to a tracker
  assign unused_local_tracker = ^{local_i.tracker, grant_idx};

  assign remote_ready_o = grant[SOURCE_REMOTE];
  assign local_ready_o = grant[SOURCE_LOCAL];
  assign fill_ready_o = grant[SOURCE_FILL];

  always_comb begin
    read_slot_o = remote_i.slot;
    read_entry  = remote_i.entry;
    read_dest   = source_dest[SOURCE_REMOTE];
    if (grant[SOURCE_LOCAL]) begin
      read_slot_o = local_i.slot;
      read_entry  = local_i.entry;
      read_dest   = DEST_TRACKER;
    end else if (grant[SOURCE_FILL]) begin
      read_slot_o = fill_i.slot;
      read_dest   = DEST_FILTER;
    end
  end

  assign read_en_o    = grant_valid;
  assign free_valid_o = grant_valid;
  assign free_slot_o  = read_slot_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      land_dest_q  <= read_dest;
      land_entry_q <= read_entry;
      land_wbuf_q  <= fill_i.wbuf;
    end
  end

  // ===========================================================================
  // Landing
  // ===========================================================================

  always_comb begin
    tokens_in = '0;
    tokens_in.entry = land_entry_q;
    tokens_in.pkt = read_data_i;

    home_in = tokens_pkt(
      CLS_WB,
      socket_id_i,
      home_of(
        read_data_i.hdr.addr, home_lsb_i
      ),
      read_data_i.hdr.tag,
      read_data_i.hdr.addr,
      read_data_i.hdr.tokens,
      read_data_i.hdr.owner,
      read_data_i.hdr.dirty,
      read_data_i.hdr.poison,
      read_data_i.hdr.has_data,
      read_data_i.data
    );

    write_in = '0;
    write_in.wbuf = land_wbuf_q;
    write_in.dirty = 1'b1;
    write_in.poison = read_data_i.hdr.poison;
    write_in.data = read_data_i.data;

    push = '0;
    if (land_valid_q) begin
      push[land_dest_q] = 1'b1;
    end
  end

  tsy_fifo #(
      .WIDTH($bits(tsy_trk_tokens_t)),
      .DEPTH(ARR_OUT_DEPTH)
  ) u_tokens_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push[DEST_TRACKER]),
      .push_ready_o(push_ready[DEST_TRACKER]),
      .push_data_i (tokens_in),
      .pop_valid_o (tokens_valid_o),
      .pop_ready_i (tokens_ready_i),
      .pop_data_o  (tokens_o),
      .count_o     (count[DEST_TRACKER])
  );

  tsy_fifo #(
      .WIDTH($bits(tsy_pkt_t)),
      .DEPTH(ARR_OUT_DEPTH)
  ) u_home_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push[DEST_HOME]),
      .push_ready_o(push_ready[DEST_HOME]),
      .push_data_i (home_in),
      .pop_valid_o (inject_wb_valid_o),
      .pop_ready_i (inject_wb_ready_i),
      .pop_data_o  (inject_wb_o),
      .count_o     (count[DEST_HOME])
  );

  tsy_fifo #(
      .WIDTH($bits(tsy_mesh_fwdat_t)),
      .DEPTH(ARR_OUT_DEPTH)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push[DEST_FILTER]),
      .push_ready_o(push_ready[DEST_FILTER]),
      .push_data_i (write_in),
      .pop_valid_o (filter_write_data_valid_o),
      .pop_ready_i (filter_write_data_ready_i),
      .pop_data_o  (filter_write_data_o),
      .count_o     (count[DEST_FILTER])
  );

  assign idle_o = !land_valid_q && !tokens_valid_o && !inject_wb_valid_o
                  && !filter_write_data_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar d = 0; d < ARR_NUM_DEST; d++) begin : g_assert
    `TSY_ASSERT_IF(a_land_room, push[d], push_ready[d], clk_i, rst_ni)
  end
  `TSY_ASSERT(a_land_dest, land_valid_q |-> (32'(land_dest_q) < ARR_NUM_DEST), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_land_known, land_valid_q, !$isunknown(read_data_i.hdr), clk_i, rst_ni)
  `TSY_ASSERT(a_tokens_hold, tokens_valid_o && !tokens_ready_i |=> tokens_valid_o && $stable
                             (tokens_o), clk_i, rst_ni)
  `TSY_ASSERT(a_wb_hold, inject_wb_valid_o && !inject_wb_ready_i |=> inject_wb_valid_o && $stable
                         (inject_wb_o), clk_i, rst_ni)
  `TSY_ASSERT(
      a_write_hold,
      filter_write_data_valid_o && !filter_write_data_ready_i |=> filter_write_data_valid_o && $stable
      (filter_write_data_o), clk_i, rst_ni)

endmodule
