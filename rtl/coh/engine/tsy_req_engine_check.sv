// =============================================================================
// tsy_req_engine_check.sv : persistent table checks of intake requests
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_check
  import tsy_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests taken by the sources, with their slot and line
    input logic [RQE_SOURCES-1:0]                  accept_i,
    input logic [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] addr_i,
    input logic [RQE_SOURCES-1:0][ RQE_SLOT_W-1:0] free_slot_i,
    input logic [RQE_SOURCES-1:0][  RQE_SLOTS-1:0] slot_set_i,

    // Local request taken from its bank queue, and whether it got an entry
    input logic                    local_taken_i,
    input logic [RQE_SOURCE_W-1:0] local_source_i,
    input logic [  RQE_SLOT_W-1:0] local_slot_i,
    input logic                    local_alloc_i,
    input logic [   RQE_IDX_W-1:0] local_index_i,

    // Persistent table lookups, one per source, answered three cycles later
    output logic [RQE_SOURCES-1:0]                  lookup_valid_o,
    output logic [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic [RQE_SOURCES-1:0]                  lookup_active_i,

    // Check results of local entries allocated before their lookup returned
    output tsy_rqe_check_t [RQE_SOURCES-1:0] check_o,

    // Check flags of every slot, and the slot that the table answers
    output logic [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] checked_o,
    output logic [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] blocked_o,
    output logic [RQE_SOURCES-1:0]                 result_valid_o,
    output logic [RQE_SOURCES-1:0][RQE_SLOT_W-1:0] result_slot_o,
    output logic [RQE_SOURCES-1:0]                 result_taken_o
);

  localparam int unsigned LOOKUP_STAGES = 3;

  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0]                 checked_q;
  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0]                 blocked_q;
  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0]                 taken_q;
  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0]                 allocated_q;
  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0][ RQE_IDX_W-1:0] slot_entry_q;


  logic           [RQE_SOURCES-1:0][LOOKUP_STAGES-1:0]                 lookup_pending_q;
  logic           [RQE_SOURCES-1:0][LOOKUP_STAGES-1:0][RQE_SLOT_W-1:0] lookup_slot_q;
  logic           [RQE_SOURCES-1:0][    RQE_SLOTS-1:0]                 local_take;
  tsy_rqe_check_t [RQE_SOURCES-1:0]                                    check_d;
  logic           [RQE_SOURCES-1:0]                                    check_valid_q;
  logic           [RQE_SOURCES-1:0][    RQE_IDX_W-1:0]                 check_index_q;
  logic           [RQE_SOURCES-1:0]                                    check_blocked_q;

  for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_check
    assign lookup_valid_o[s] = accept_i[s];
    assign lookup_addr_o[s]  = accept_i[s] ? addr_i[s] : '0;

    // Slot of the lookup that the table answers this cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_pending_q[s] <= '0;
      end else begin
        lookup_pending_q[s] <= {lookup_pending_q[s][LOOKUP_STAGES-2:0], accept_i[s]};
      end
    end

    always_ff @(posedge clk_i) begin
      lookup_slot_q[s] <= {lookup_slot_q[s][LOOKUP_STAGES-2:0], free_slot_i[s]};
    end

    assign result_valid_o[s] = lookup_pending_q[s][LOOKUP_STAGES-1];
    assign result_slot_o[s]  = lookup_slot_q[s][LOOKUP_STAGES-1];

    always_comb begin
      local_take[s] = '0;
      local_take[s][local_slot_i] = local_taken_i && (local_source_i == RQE_SOURCE_W'(s));
    end

    // A local request taken before its check has an entry that must learn
    // the result, because its acquire is already on the way
    assign result_taken_o[s] = taken_q[s][result_slot_o[s]] || local_take[s][result_slot_o[s]];

    always_comb begin
      check_d[s]         = '0;
      check_d[s].blocked = lookup_active_i[s];
      if (taken_q[s][result_slot_o[s]]) begin
        check_d[s].valid = result_valid_o[s] && allocated_q[s][result_slot_o[s]];
        check_d[s].index = slot_entry_q[s][result_slot_o[s]];
      end else begin
        check_d[s].valid = result_valid_o[s] && local_take[s][result_slot_o[s]] && local_alloc_i;
        check_d[s].index = local_index_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_valid_q[s] <= 1'b0;
      end else begin
        check_valid_q[s] <= check_d[s].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      check_index_q[s]   <= check_d[s].index;
      check_blocked_q[s] <= check_d[s].blocked;
    end

    assign check_o[s].valid   = check_valid_q[s];
    assign check_o[s].index   = check_index_q[s];
    assign check_o[s].blocked = check_blocked_q[s];

    // Check flags of every slot, cleared when the slot is taken again
    for (genvar slot = 0; slot < RQE_SLOTS; slot++) begin : g_slot
      logic result_hit;

      assign result_hit = result_valid_o[s] && (result_slot_o[s] == RQE_SLOT_W'(slot));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          checked_q[s][slot]   <= 1'b0;
          blocked_q[s][slot]   <= 1'b0;
          taken_q[s][slot]     <= 1'b0;
          allocated_q[s][slot] <= 1'b0;
        end else if (slot_set_i[s][slot]) begin
          checked_q[s][slot]   <= 1'b0;
          blocked_q[s][slot]   <= 1'b0;
          taken_q[s][slot]     <= 1'b0;
          allocated_q[s][slot] <= 1'b0;
        end else begin
          if (result_hit) begin
            checked_q[s][slot] <= 1'b1;
            blocked_q[s][slot] <= lookup_active_i[s];
          end
          if (local_take[s][slot]) begin
            taken_q[s][slot]     <= 1'b1;
            allocated_q[s][slot] <= local_alloc_i;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (local_take[s][slot]) begin
          slot_entry_q[s][slot] <= local_index_i;
        end
      end
    end
  end

  assign checked_o = checked_q;
  assign blocked_o = blocked_q;

  `TSY_ASSERT_IF(a_local_alloc_taken, local_alloc_i, local_taken_i, clk_i, rst_ni)

endmodule
