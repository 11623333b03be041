// =============================================================================
// tsy_tcache_pkg.sv : socket token cache entry and port types
// =============================================================================

package tsy_tcache_pkg;

  import tsy_pkg::*;
  import tsy_tag_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned TC_NUM_REQ = 8;
  localparam int unsigned TC_RSP_DEPTH = 4;
  localparam int unsigned TC_WAY_LIMIT_W = 5;

  localparam logic [TAG_ERR_CODE_W-1:0] ERR_CODE_TC_UNCORRECTED = 5'h0C;

  // Capacity eviction slots bind as port agents above the requester ports
  localparam int unsigned TC_EVICT_AGENT_BASE = 32;
  localparam int unsigned TC_EVICT_AGENTS = 32;

  // ===========================================================================
  // Entry and port payloads
  // ===========================================================================

  typedef struct packed {
    logic [TOKEN_W-1:0]      tokens;
    logic                    owner;
    logic                    dirty;
    logic [NUM_CLUSTERS-1:0] presence;
    logic [CLUSTER_W-1:0]    responsible;
    logic                    resp_valid;
  } tsy_tc_fields_t;

  localparam int unsigned TC_FIELDS_W = $bits(tsy_tc_fields_t);

  typedef struct packed {
    tsy_tag_op_e            op;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TAG_ID_W-1:0]    id;
    tsy_agent_t             agent;
    tsy_tc_fields_t         fields;
  } tsy_tc_req_t;

  typedef struct packed {
    tsy_tag_status_e        status;
    logic [TAG_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] addr;
    logic [TAG_WAY_W-1:0]   way;
    tsy_tag_state_e         state;
    tsy_agent_t             agent;
    tsy_tc_fields_t         fields;
  } tsy_tc_rsp_t;

  // A released line with no tokens and no cluster copy is freed
  function automatic logic tc_frees(logic [TOKEN_W-1:0] tokens, logic [NUM_CLUSTERS-1:0] presence);
    return (tokens == '0) && (presence == '0);
  endfunction

endpackage
