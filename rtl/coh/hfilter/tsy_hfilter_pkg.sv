// =============================================================================
// tsy_hfilter_pkg.sv : home token filter entry and port types
// =============================================================================

package tsy_hfilter_pkg;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned HF_NUM_REQ = 4;
  localparam int unsigned HF_RSP_DEPTH = 4;

  localparam logic [TAG_ERR_CODE_W-1:0] ERR_CODE_HF_UNCORRECTED = 5'h0D;

  // ===========================================================================
  // Entry and port payloads
  // ===========================================================================

  typedef struct packed {
    logic [TOKEN_W-1:0] tokens;
    logic               owner;
    logic               write_pending;
  } tsy_hf_fields_t;

  localparam int unsigned HF_FIELDS_W = $bits(tsy_hf_fields_t);

  // Field positions for the token return
  localparam int unsigned HF_PENDING_BIT = 0;
  localparam int unsigned HF_OWNER_BIT = 1;
  localparam int unsigned HF_TOKENS_LSB = 2;

  // A new way starts with every token home, as a miss reads
  localparam tsy_hf_fields_t HF_ALLOC_FIELDS = '{
      tokens: TOKEN_W'(NUM_TOKENS),
      owner: 1'b1,
      write_pending: 1'b0
  };

  typedef struct packed {
    tsy_tag_op_e            op;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TAG_ID_W-1:0]    id;
    tsy_agent_t             agent;
    tsy_hf_fields_t         fields;
  } tsy_hf_req_t;

  typedef struct packed {
    tsy_tag_status_e        status;
    logic [TAG_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TAG_WAY_W-1:0]   way;
    tsy_tag_state_e         state;
    tsy_agent_t             agent;
    tsy_hf_fields_t         fields;
  } tsy_hf_rsp_t;

  // A released line with every token home and no write in flight is freed
  function automatic logic hf_frees(logic [TOKEN_W-1:0] tokens, logic write_pending);
    return (tokens == TOKEN_W'(NUM_TOKENS)) && !write_pending;
  endfunction

endpackage
