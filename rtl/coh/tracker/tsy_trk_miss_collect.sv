// =============================================================================
// tsy_trk_miss_collect.sv : tokens, snoop data and copies for the entries
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_collect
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

    // Entry status
    input logic [N-1:0][LINE_ADDR_W-1:0] addr_i,
    input logic [N-1:0]                  accepting_i,

    // Inbound streams
    input  logic            tokens_valid_i,
    output logic            tokens_ready_o,
    input  tsy_trk_tokens_t tokens_i,

    input  logic               snoop_done_valid_i,
    output logic               snoop_done_ready_o,
    input  tsy_mesh_snp_done_t snoop_done_i,

    input  logic             handoff_valid_i,
    output logic             handoff_ready_o,
    output logic             handoff_accept_o,
    input  tsy_trk_handoff_t handoff_i,

    // Entry events
    output logic              [          N-1:0] token_vec_o,
    output tsy_trk_token_ev_t                   token_o,
    output logic              [          N-1:0] snoop_done_vec_o,
    output logic                                snoop_done_has_data_o,
    output logic                                snoop_done_dirty_o,
    output logic                                snoop_done_poison_o,
    output logic                                copy_done_valid_o,
    output logic              [ COPY_IDX_W-1:0] copy_done_slot_o,
    output logic                                evict_done_valid_o,
    output logic              [EVICT_IDX_W-1:0] evict_done_slot_o,
    output logic              [     LINE_W-1:0] snoop_done_data_o,
    output logic              [          N-1:0] leave_vec_o,
    output tsy_trk_leave_ev_t                   leave_o,

    // Line buffer writes
    output logic              line_write_o,
    output logic [ IDX_W-1:0] line_write_entry_o,
    output logic [LINE_W-1:0] line_write_data_o,

    // Tokens that no entry takes, on their way home
    output logic     home_valid_o,
    input  logic     home_ready_i,
    output tsy_pkt_t home_o,

    output logic busy_o
);

  localparam int unsigned PKT_W = $bits(tsy_pkt_t);
  localparam int unsigned PAD_N = 2 ** IDX_W;

  // Reads at an index past the last entry give zero, so that no index value
  // leaves the result unknown
  logic [PAD_N-1:0][LINE_ADDR_W-1:0] addr_pad;
  logic [PAD_N-1:0]                  accepting_pad;

  assign addr_pad      = (PAD_N * LINE_ADDR_W)'(addr_i);
  assign accepting_pad = PAD_N'(accepting_i);

  // ===========================================================================
  // Tokens
  // ===========================================================================

  logic                        tk_valid_q;
  tsy_trk_tokens_t             tk_q;
  logic                        tk_match_q;
  logic                        tk_spare_valid_q;
  tsy_trk_tokens_t             tk_spare_q;
  tsy_trk_tokens_t             tk_in;
  logic                        tk_take;
  logic                        tk_load;
  logic                        tk_accept;
  logic                        tk_advance;
  logic                        tk_write;
  logic            [IDX_W-1:0] tk_in_entry;
  logic            [IDX_W-1:0] tk_entry;

  logic                        home_push;
  logic                        home_push_ready;
  tsy_pkt_t                    home_pkt;
  logic            [      1:0] home_count;

  // A spare register takes tokens while the head waits, so that the ready
  // comes from a register and not through the accept below, which selects
  // over every entry
  assign tokens_ready_o = !tk_spare_valid_q;
  assign tk_take        = tokens_valid_i && tokens_ready_o;
  assign tk_load        = !tk_valid_q || tk_advance;
  assign tk_in          = tk_spare_valid_q ? tk_spare_q : tokens_i;
  assign tk_in_entry    = IDX_W'(tk_in.entry);
  assign tk_entry       = IDX_W'(tk_q.entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tk_valid_q       <= 1'b0;
      tk_spare_valid_q <= 1'b0;
    end else if (tk_load) begin
      tk_valid_q       <= tk_spare_valid_q || tk_take;
      tk_spare_valid_q <= 1'b0;
    end else if (tk_take) begin
      tk_spare_valid_q <= 1'b1;
    end
  end

  // Line compare as the tokens enter the head
  always_ff @(posedge clk_i) begin
    if (tk_load && (tk_spare_valid_q || tk_take)) begin
      tk_q       <= tk_in;
      tk_match_q <= (32'(tk_in.entry) < N) && (addr_pad[tk_in_entry] == tk_in.pkt.hdr.addr);
    end
    if (tk_take && !tk_load) begin
      tk_spare_q <= tokens_i;
    end
  end

  // The line address decides. Tokens that find no collecting entry go home.
  // The compare is a cycle old here, so accepting_i is checked again in case
  // the entry stopped collecting in between.
  assign tk_accept = tk_valid_q && tk_match_q && accepting_pad[tk_entry];
  assign home_push = tk_valid_q && !tk_accept;
  assign tk_advance = tk_accept || (home_push && home_push_ready);
  assign tk_write = tk_accept && tk_q.pkt.hdr.has_data;

  assign token_vec_o = tk_accept ? (N'(1) << tk_entry) : '0;
  assign token_o = '{
          tokens: tk_q.pkt.hdr.tokens,
          owner: tk_q.pkt.hdr.owner,
          dirty: tk_q.pkt.hdr.dirty,
          poison: tk_q.pkt.hdr.poison,
          has_data: tk_q.pkt.hdr.has_data
      };

  assign home_pkt = tokens_pkt(
      CLS_WB,
      socket_id_i,
      home_of(
          tk_q.pkt.hdr.addr, home_lsb_i
      ),
      tk_q.pkt.hdr.tag,
      tk_q.pkt.hdr.addr,
      tk_q.pkt.hdr.tokens,
      tk_q.pkt.hdr.owner,
      tk_q.pkt.hdr.dirty,
      tk_q.pkt.hdr.poison,
      tk_q.pkt.hdr.has_data,
      tk_q.pkt.data
  );

  tsy_fifo #(
      .WIDTH(PKT_W),
      .DEPTH(2)
  ) u_home_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(home_push),
      .push_ready_o(home_push_ready),
      .push_data_i (home_pkt),
      .pop_valid_o (home_valid_o),
      .pop_ready_i (home_ready_i),
      .pop_data_o  (home_o),
      .count_o     (home_count)
  );

  // ===========================================================================
  // Snoop completions
  // ===========================================================================

  logic               sd_valid_q;
  tsy_mesh_snp_done_t sd_q;
  logic               sd_spare_valid_q;
  tsy_mesh_snp_done_t sd_spare_q;
  logic               sd_take;
  logic               sd_load;
  logic               sd_entry;
  logic               sd_copy;
  logic               sd_evict;
  logic               sd_advance;
  logic               sd_write;

  assign sd_entry = (32'(sd_q.id) < N);
  assign sd_copy = (32'(sd_q.id) >= COPY_SNOOP_BASE) && (32'(sd_q.id) < EVICT_SNOOP_BASE);
  assign sd_evict = (32'(sd_q.id) >= EVICT_SNOOP_BASE);
  assign sd_advance = sd_valid_q && !(sd_entry && sd_q.has_data && tk_write);
  assign sd_write = sd_advance && sd_entry && sd_q.has_data;

  // A spare register takes a completion while the head waits on a line write
  // of the tokens stage. The ready to the mesh then comes from that register
  // alone, and not through the tokens stage's select over every entry.
  assign snoop_done_ready_o = !sd_spare_valid_q;
  assign sd_take = snoop_done_valid_i && snoop_done_ready_o;
  assign sd_load = !sd_valid_q || sd_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sd_valid_q       <= 1'b0;
      sd_spare_valid_q <= 1'b0;
    end else if (sd_load) begin
      sd_valid_q       <= sd_spare_valid_q || sd_take;
      sd_spare_valid_q <= 1'b0;
    end else if (sd_take) begin
      sd_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sd_load && (sd_spare_valid_q || sd_take)) begin
      sd_q <= sd_spare_valid_q ? sd_spare_q : snoop_done_i;
    end
    if (sd_take && !sd_load) begin
      sd_spare_q <= snoop_done_i;
    end
  end

  assign snoop_done_vec_o      = (sd_advance && sd_entry) ? (N'(1) << IDX_W'(sd_q.id)) : '0;
  assign snoop_done_has_data_o = sd_q.has_data;
  assign snoop_done_dirty_o    = sd_q.dirty;
  assign snoop_done_poison_o   = sd_q.poison;
  assign copy_done_valid_o     = sd_advance && sd_copy;
  assign copy_done_slot_o      = COPY_IDX_W'(sd_q.id - AGENT_IDX_W'(COPY_SNOOP_BASE));
  assign evict_done_valid_o    = sd_advance && sd_evict;
  assign evict_done_slot_o     = EVICT_IDX_W'(sd_q.id - AGENT_IDX_W'(EVICT_SNOOP_BASE));
  assign snoop_done_data_o     = sd_q.data;

  // ===========================================================================
  // Copies leaving lines held by entries
  // ===========================================================================

  logic ho_checked_q;
  logic ho_match_q;
  logic ho_write;

  // The line compare takes its own cycle before the handoff is applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_checked_q <= 1'b0;
    end else if (handoff_ready_o) begin
      ho_checked_q <= 1'b0;
    end else if (handoff_valid_i) begin
      ho_checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handoff_valid_i && !ho_checked_q) begin
      ho_match_q <= (addr_pad[handoff_i.entry] == handoff_i.addr);
    end
  end

  assign handoff_accept_o = ho_match_q && accepting_pad[handoff_i.entry];
  assign ho_write         = handoff_accept_o && handoff_i.leave.has_data;
  assign handoff_ready_o  = ho_checked_q && !(ho_write && (tk_write || sd_write));
  assign leave_vec_o      = (handoff_ready_o && handoff_accept_o) ? (N'(1) << handoff_i.entry) : '0;
  assign leave_o          = handoff_i.leave;

  // Line writes: tokens first, then snoop data, then written-back data
  always_comb begin
    line_write_o       = 1'b0;
    line_write_entry_o = tk_entry;
    line_write_data_o  = tk_q.pkt.data;
    if (tk_write) begin
      line_write_o = 1'b1;
    end else if (sd_write) begin
      line_write_o       = 1'b1;
      line_write_entry_o = IDX_W'(sd_q.id);
      line_write_data_o  = sd_q.data;
    end else if (handoff_ready_o && ho_write) begin
      line_write_o       = 1'b1;
      line_write_entry_o = handoff_i.entry;
      line_write_data_o  = handoff_i.data;
    end
  end


  assign busy_o = tk_valid_q || sd_valid_q || home_valid_o;

  logic unused_collect;

  assign unused_collect = ^{home_count, sd_q.addr, sd_q.states, tokens_i.pkt.end_error};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tokens_in_hold, tokens_valid_i && !tokens_ready_o |=> tokens_valid_i && $stable
                                (tokens_i), clk_i, rst_ni)

  `TSY_ASSERT_IF(a_tokens_entry, tokens_valid_i, 32'(tokens_i.entry) < N, clk_i, rst_ni)

  `TSY_ASSERT_IF(a_tokens_opcode, tokens_valid_i, tokens_i.pkt.hdr.opcode == OP_TOKENS, clk_i,
                 rst_ni)

  `TSY_ASSERT(a_one_line_write, $onehot0({tk_write, sd_write, handoff_ready_o && ho_write}), clk_i,
              rst_ni)

  `TSY_COVER(c_tokens_home, home_push && home_push_ready, clk_i, rst_ni)

  `TSY_ASSERT_IF(
      a_snoop_done_id, snoop_done_valid_i,
      (32'(snoop_done_i.id) < N) || ((32'(snoop_done_i.id) >= COPY_SNOOP_BASE) && (32'(snoop_done_i.id) < EVICT_SNOOP_BASE + EVICT_SLOTS)),
      clk_i, rst_ni)

endmodule
