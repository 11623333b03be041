// =============================================================================
// tsy_req_engine_mesh.sv : mesh streams and done pulses of the entries
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_mesh
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    // Requests of every entry, and the entry that each stream took
    input  logic [RQE_ENTRIES-1:0] mesh_req_request_i,
    input  logic [RQE_ENTRIES-1:0] ack_request_i,
    input  logic [RQE_ENTRIES-1:0] snoop_request_i,
    input  logic [RQE_ENTRIES-1:0] done_request_i,
    output logic [RQE_ENTRIES-1:0] mesh_req_taken_o,
    output logic [RQE_ENTRIES-1:0] ack_taken_o,
    output logic [RQE_ENTRIES-1:0] snoop_taken_o,
    output logic [RQE_ENTRIES-1:0] done_taken_o,

    output logic           mesh_req_valid_o,
    input  logic           mesh_req_ready_i,
    output tsy_mesh_ereq_t mesh_req_o,

    input  logic                 write_ack_valid_i,
    output logic                 write_ack_ready_o,
    input  logic [RQE_IDX_W-1:0] write_ack_i,
    output logic                 write_ack_take_o,
    output logic [RQE_IDX_W-1:0] write_ack_index_o,

    output logic                 ack_valid_o,
    input  logic                 ack_ready_i,
    output logic [RQE_IDX_W-1:0] ack_o,

    output logic              snoop_valid_o,
    input  logic              snoop_ready_i,
    output tsy_mesh_snp_req_t snoop_o,

    output logic                 done_valid_o,
    output logic [RQE_IDX_W-1:0] done_entry_o
);

  // Only the data stage reads along with its pick, and only its pick's
  // one-hot hold is read
  logic [3:0]                  unused_load;
  logic [3:0][  RQE_IDX_W-1:0] unused_load_index;
  logic [3:0][RQE_ENTRIES-1:0] unused_held;
  logic                        unused_loads;

  assign unused_loads = ^{unused_load, unused_load_index, unused_held};

  // ===========================================================================
  // Reads and writes to the local home
  // ===========================================================================

  logic                 mesh_req_valid;
  logic [RQE_IDX_W-1:0] mesh_req_index;
  logic [RQE_IDX_W-1:0] mesh_req_read;

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_mesh_req_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (mesh_req_request_i),
      .valid_o     (mesh_req_valid),
      .ready_i     (mesh_req_ready_i),
      .index_o     (mesh_req_index),
      .held_o      (unused_held[0]),
      .load_o      (unused_load[0]),
      .load_index_o(unused_load_index[0]),
      .taken_o     (mesh_req_taken_o)
  );

  assign mesh_req_valid_o = mesh_req_valid;
  assign mesh_req_read    = entry_held(mesh_req_index);

  always_comb begin
    mesh_req_o       = '0;
    mesh_req_o.entry = mesh_req_index;
    mesh_req_o.addr  = entry_i[mesh_req_read].addr;
    if (state_i[mesh_req_read] == RQE_WLINE_REQ) begin
      mesh_req_o.opcode = MREQ_WRITE_LINE;
    end else if (entry_i[mesh_req_read].plan.unique_access) begin
      mesh_req_o.opcode = MREQ_READ_UNIQUE;
    end else begin
      mesh_req_o.opcode = MREQ_READ_SHARED;
    end
  end

  // Completion acknowledge of each read
  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_ack_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (ack_request_i),
      .valid_o     (ack_valid_o),
      .ready_i     (ack_ready_i),
      .index_o     (ack_o),
      .held_o      (unused_held[1]),
      .load_o      (unused_load[1]),
      .load_index_o(unused_load_index[1]),
      .taken_o     (ack_taken_o)
  );

  // An acknowledge goes to its entry only while that entry waits for it. It
  // reaches the entry a cycle later, so the mesh interface's queue ends at a
  // register, and an entry whose acknowledge is on its way no longer waits.
  logic                 write_ack_take;
  logic                 write_ack_take_q;
  logic [RQE_IDX_W-1:0] write_ack_index_q;

  assign write_ack_ready_o = run_i;
  assign write_ack_take    = write_ack_valid_i && run_i && (32'(write_ack_i) < RQE_ENTRIES)
                             && (state_i[entry_held(write_ack_i)] == RQE_WACK_WAIT)
                             && !(write_ack_take_q && (write_ack_index_q == write_ack_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ack_take_q <= 1'b0;
    end else begin
      write_ack_take_q <= write_ack_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_ack_take) begin
      write_ack_index_q <= write_ack_i;
    end
  end

  assign write_ack_take_o  = write_ack_take_q;
  assign write_ack_index_o = write_ack_index_q;

  // ===========================================================================
  // Cluster snoops of remote lines
  // ===========================================================================

  logic                 snoop_valid;
  logic [RQE_IDX_W-1:0] snoop_index;
  logic [RQE_IDX_W-1:0] snoop_read;

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_snoop_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (snoop_request_i),
      .valid_o     (snoop_valid),
      .ready_i     (snoop_ready_i),
      .index_o     (snoop_index),
      .held_o      (unused_held[2]),
      .load_o      (unused_load[2]),
      .load_index_o(unused_load_index[2]),
      .taken_o     (snoop_taken_o)
  );

  assign snoop_valid_o = snoop_valid;
  assign snoop_read    = entry_held(snoop_index);

  always_comb begin
    snoop_o = '0;
    snoop_o.id = AGENT_IDX_W'(snoop_index);
    snoop_o.opcode = (entry_i[snoop_read].plan.unique_access || entry_i[snoop_read].plan.invalidate)
                   ? MSNP_UNIQUE : MSNP_SHARED;
    snoop_o.presence = snoop_targets(
      entry_i[snoop_read].keep.presence,
      entry_i[snoop_read].keep.responsible,
      entry_i[snoop_read].keep.resp_valid,
      entry_i[snoop_read].plan.unique_access
    );
    snoop_o.addr = entry_i[snoop_read].addr;
  end

  // ===========================================================================
  // Done pulses
  // ===========================================================================

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_done_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (done_request_i),
      .valid_o     (done_valid_o),
      .ready_i     (1'b1),
      .index_o     (done_entry_o),
      .held_o      (unused_held[3]),
      .load_o      (unused_load[3]),
      .load_index_o(unused_load_index[3]),
      .taken_o     (done_taken_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Streams hold their payload until taken
  `TSY_ASSERT_IF(a_mesh_req_hold, mesh_req_valid_o && !mesh_req_ready_i,
                 ##1 mesh_req_valid_o && $stable(mesh_req_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ack_hold, ack_valid_o && !ack_ready_i, ##1 ack_valid_o && $stable(ack_o), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_snoop_hold, snoop_valid_o && !snoop_ready_i, ##1 snoop_valid_o && $stable
                                                                (snoop_o), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)

endmodule
