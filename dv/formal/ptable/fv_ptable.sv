// =============================================================================
// fv_ptable.sv : persistent-request table against a legal environment
// =============================================================================

// Sockets that send, the own one included, and lookup ports checked. The
// lookup ports are copies of one generate body. The checker's bind reads
// these here, because a bind takes its parameters in the scope of the table.
package fv_ptable_pkg;
  localparam int unsigned FV_SOCKETS = 2;
  localparam int unsigned FV_LOOKUPS = 1;
endpackage

module fv_ptable
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
#(
    parameter int unsigned OWN_SOCKET    = 1,
    parameter int unsigned LINE_BITS     = 1,
    parameter int unsigned ACTION_DEPTH  = 2,
    parameter int unsigned INJECT_DEPTH  = 2,
    parameter int unsigned RESEND_PERIOD = 2
) (
    input logic clk_i,

    // Remote messages, free within the rules the checker assumes
    input logic                     persist_valid_i,
    input logic                     persist_deactivate_i,
    input logic [     SOCKET_W-1:0] persist_src_i,
    input logic [      PSLOT_W-1:0] persist_slot_i,
    input logic                     persist_write_i,
    input logic [    LINE_BITS-1:0] persist_line_i,
    input logic                     inject_ready_i,

    // Own slots
    input logic                 miss_valid_i,
    input logic                 miss_deactivate_i,
    input logic [  PSLOT_W-1:0] miss_slot_i,
    input logic                 miss_write_i,
    input logic [LINE_BITS-1:0] miss_line_i,
    input logic                 recall_valid_i,
    input logic                 recall_deactivate_i,
    input logic [LINE_BITS-1:0] recall_line_i,

    // Lookups, queries and the action queue
    input logic [PT_LOOKUPS-1:0]                lookup_valid_i,
    input logic [PT_LOOKUPS-1:0][LINE_BITS-1:0] lookup_line_i,
    input logic                                 query_valid_i,
    input logic [LINE_BITS-1:0]                 query_line_i,
    input logic                                 action_ready_i
);

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Lines are the lowest few addresses
  tsy_pkt_t                                    persist_pkt;
  logic     [PT_LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr;

  always_comb begin
    persist_pkt            = '0;
    persist_pkt.hdr.cls    = CLS_PER;
    persist_pkt.hdr.opcode = persist_deactivate_i ? OP_PDEACT : OP_PACT;
    persist_pkt.hdr.src    = persist_src_i;
    persist_pkt.hdr.bcast  = 1'b1;
    persist_pkt.hdr.addr   = LINE_ADDR_W'(persist_line_i);
    persist_pkt.hdr.pslot  = persist_slot_i;
    persist_pkt.hdr.pwrite = persist_write_i;
    for (int p = 0; p < PT_LOOKUPS; p++) begin
      lookup_addr[p] = LINE_ADDR_W'(lookup_line_i[p]);
    end
  end

  logic                                  persist_ready;
  logic                                  inject_valid;
  tsy_pkt_t                              inject_pkt;
  logic                                  miss_ready;
  logic                                  recall_ready;
  logic     [PT_LOOKUPS-1:0]             lookup_result_valid;
  logic     [PT_LOOKUPS-1:0]             lookup_active;
  logic     [PT_LOOKUPS-1:0][SOCKET_W-1:0] lookup_socket;
  logic     [PT_LOOKUPS-1:0][ PSLOT_W-1:0] lookup_slot;
  logic     [PT_LOOKUPS-1:0]             lookup_write;
  logic                                  query_result_valid;
  logic                                  query_marked;
  logic                                  action_valid;
  tsy_ptable_action_t                    action;
  logic                                  idle;

  tsy_ptable #(
      .ACTION_DEPTH (ACTION_DEPTH),
      .INJECT_DEPTH (INJECT_DEPTH),
      .RESEND_PERIOD(RESEND_PERIOD)
  ) dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .socket_id_i          (SOCKET_W'(OWN_SOCKET)),
      .persist_valid_i      (persist_valid_i),
      .persist_ready_o      (persist_ready),
      .persist_pkt_i        (persist_pkt),
      .inject_valid_o       (inject_valid),
      .inject_ready_i       (inject_ready_i),
      .inject_pkt_o         (inject_pkt),
      .miss_valid_i         (miss_valid_i),
      .miss_ready_o         (miss_ready),
      .miss_deactivate_i    (miss_deactivate_i),
      .miss_slot_i          (miss_slot_i),
      .miss_write_i         (miss_write_i),
      .miss_addr_i          (LINE_ADDR_W'(miss_line_i)),
      .recall_valid_i       (recall_valid_i),
      .recall_ready_o       (recall_ready),
      .recall_deactivate_i  (recall_deactivate_i),
      .recall_addr_i        (LINE_ADDR_W'(recall_line_i)),
      .lookup_valid_i       (lookup_valid_i),
      .lookup_addr_i        (lookup_addr),
      .lookup_result_valid_o(lookup_result_valid),
      .lookup_active_o      (lookup_active),
      .lookup_socket_o      (lookup_socket),
      .lookup_slot_o        (lookup_slot),
      .lookup_write_o       (lookup_write),
      .query_valid_i        (query_valid_i),
      .query_addr_i         (LINE_ADDR_W'(query_line_i)),
      .query_result_valid_o (query_result_valid),
      .query_marked_o       (query_marked),
      .action_valid_o       (action_valid),
      .action_ready_i       (action_ready_i),
      .action_o             (action),
      .idle_o               (idle)
  );

  bind dut tb_ptable_props #(
      .SOCKETS_USED   (fv_ptable_pkg::FV_SOCKETS),
      .LOOKUPS_CHECKED(fv_ptable_pkg::FV_LOOKUPS)
  ) u_props (.*);

endmodule
