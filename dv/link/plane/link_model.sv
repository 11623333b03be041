// =============================================================================
// link_model.sv : one CXS link direction with latency and faults
// =============================================================================

module link_model
  import tsy_pkg::*;
  import link_plane_pkg::*;
#(
  parameter int unsigned MAX_LATENCY = 64
) (
  input  logic                     clk_i,
  input  int unsigned              link_i,
  input  logic                     clear_i,
  input  int unsigned              fwd_latency_i,
  input  int unsigned              rev_latency_i,
  input  int unsigned              fault_i,
  output int unsigned              fault_count_o,

  // Sender TX pins
  input  logic                     tx_valid_i,
  input  logic                     tx_validchk_i,
  input  logic [FLIT_W-1:0]        tx_data_i,
  input  logic [CXS_DATACHK_W-1:0] tx_datachk_i,
  input  logic [CXS_CNTL_W-1:0]    tx_cntl_i,
  input  logic [CXS_CNTLCHK_W-1:0] tx_cntlchk_i,
  input  logic                     tx_crdrtn_i,
  input  logic                     tx_crdrtnchk_i,
  input  logic                     tx_activereq_i,
  input  logic                     tx_activereqchk_i,
  output logic                     tx_crdgnt_o,
  output logic                     tx_crdgntchk_o,
  output logic                     tx_activeack_o,
  output logic                     tx_activeackchk_o,
  output logic                     tx_deacthint_o,

  // Receiver RX pins
  output logic                     rx_valid_o,
  output logic                     rx_validchk_o,
  output logic [FLIT_W-1:0]        rx_data_o,
  output logic [CXS_DATACHK_W-1:0] rx_datachk_o,
  output logic [CXS_CNTL_W-1:0]    rx_cntl_o,
  output logic [CXS_CNTLCHK_W-1:0] rx_cntlchk_o,
  output logic                     rx_crdrtn_o,
  output logic                     rx_crdrtnchk_o,
  output logic                     rx_activereq_o,
  output logic                     rx_activereqchk_o,
  input  logic                     rx_crdgnt_i,
  input  logic                     rx_crdgntchk_i,
  input  logic                     rx_activeack_i,
  input  logic                     rx_activeackchk_i,
  input  logic                     rx_deacthint_i
);

  /*verilator no_inline_module*/

  typedef struct packed {
    logic                     valid;
    logic                     validchk;
    logic [FLIT_W-1:0]        data;
    logic [CXS_DATACHK_W-1:0] datachk;
    logic [CXS_CNTL_W-1:0]    cntl;
    logic [CXS_CNTLCHK_W-1:0] cntlchk;
    logic                     crdrtn;
    logic                     crdrtnchk;
    logic                     activereq;
    logic                     activereqchk;
  } forward_t;

  typedef struct packed {
    logic crdgnt;
    logic crdgntchk;
    logic activeack;
    logic activeackchk;
    logic deacthint;
  } reverse_t;

  // Idle wires carry correct odd parity
  localparam forward_t IDLE_FORWARD = '{
    valid: 1'b0, validchk: 1'b1, data: '0, datachk: '1, cntl: '0, cntlchk: '1,
    crdrtn: 1'b0, crdrtnchk: 1'b1, activereq: 1'b0, activereqchk: 1'b1
  };
  localparam reverse_t IDLE_REVERSE = '{
    crdgnt: 1'b0, crdgntchk: 1'b1, activeack: 1'b0, activeackchk: 1'b1, deacthint: 1'b0
  };

  forward_t    forward_ring [MAX_LATENCY];
  reverse_t    reverse_ring [MAX_LATENCY];
  int unsigned write_ptr;
  forward_t    forward_out;
  reverse_t    reverse_out;

  flit_parser  parser;
  bit          fault_done;

  // Link-layer mode (+link_layer): the CXS credit loop closes at each end of
  // the hop, as with a link-layer controller next to each bridge, and only
  // the flits and the activation pair cross the hop.
  localparam int unsigned LL_DEPTH = 160;
  bit          link_layer;
  forward_t    send_queue[$];
  forward_t    deliver_queue[$];
  int unsigned in_hop;
  int unsigned sender_credits;
  int unsigned receiver_credits;
  logic        local_crdgnt;

  // ACTIVEREQ and its check bit arrive asynchronously
  logic        req_target;
  logic        chk_target;
  int unsigned req_wait;
  int unsigned chk_wait;
  logic        req_out;
  logic        chk_out;

  initial begin
    parser     = new();
    link_layer = $test$plusargs("link_layer");
  end

  // ---------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------

  function automatic bit apply_fault(inout forward_t flit);
    tsy_cxs_cntl_t cntl;
    int unsigned   bit_pos;
    cntl = tsy_cxs_cntl_t'(flit.cntl);
    unique case (fault_i)
      FAULT_DATA: begin
        for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
          if (parser.role_line[i] && parser.owner[i].cls inside {CLS_RSP, CLS_WB}) begin
            bit_pos = i * HDR_W + rand_range(0, HDR_W - 1);
            flit.data[bit_pos] = ~flit.data[bit_pos];
            if (sb != null) begin
              sb.note_poison(link_i, parser.owner[i]);
            end
            return 1'b1;
          end
        end
      end
      FAULT_HDR: begin
        for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
          if (parser.role_hdr[i] && parser.owner[i].cls != CLS_LINK) begin
            bit_pos = i * HDR_W + rand_range(0, HDR_W - 1);
            flit.data[bit_pos] = ~flit.data[bit_pos];
            return 1'b1;
          end
        end
      end
      FAULT_CNTL: begin
        if (cntl.start != '0) begin
          bit_pos = rand_range(0, CXS_CNTL_W - 1);
          flit.cntl[bit_pos] = ~flit.cntl[bit_pos];
          return 1'b1;
        end
      end
      FAULT_END: begin
        // Only a packet that returns no credits, so the credits of the
        // reverse direction never depend on a discarded header.
        for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
          if (parser.end_slot[i] >= 0 && parser.owner[i].cls != CLS_LINK &&
              parser.owner[i].crd == '0) begin
            cntl.end_error[parser.end_slot[i]] = 1'b1;
            flit.cntl    = cntl;
            flit.cntlchk = cntl_parity(cntl);
            if (sb != null) begin
              sb.note_end_error(link_i, parser.owner[i]);
            end
            return 1'b1;
          end
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // A sent flit is parsed, and the armed fault applied to the first that
  // suits. A VALIDCHK fault takes the first cycle without a flit.
  task automatic take_flit(inout forward_t flit);
    if (fault_i == FAULT_NONE) begin
      fault_done = 1'b0;
    end
    if (fault_i == FAULT_VALID && !fault_done && tx_valid_i === 1'b0) begin
      flit.validchk = ~flit.validchk;
      fault_done    = 1'b1;
      fault_count_o <= fault_count_o + 1;
    end
    if (tx_valid_i === 1'b1) begin
      parser.feed(tx_data_i, tsy_cxs_cntl_t'(tx_cntl_i));
      parser.done_q.delete();
      parser.problems.delete();
      if (fault_i != FAULT_NONE && !fault_done) begin
        if (apply_fault(flit)) begin
          fault_done    = 1'b1;
          fault_count_o <= fault_count_o + 1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Link-layer mode
  // ---------------------------------------------------------------------------

  task automatic link_layer_cycle();
    forward_t    flit;
    forward_t    arriving;
    forward_t    out;
    reverse_t    back;
    int unsigned read_fwd;
    int unsigned read_rev;

    // Sender end: flits and credit returns of the sender's own loop
    flit          = IDLE_FORWARD;
    flit.valid    = tx_valid_i;
    flit.validchk = tx_validchk_i;
    flit.data     = tx_data_i;
    flit.datachk  = tx_datachk_i;
    flit.cntl     = tx_cntl_i;
    flit.cntlchk  = tx_cntlchk_i;
    take_flit(flit);
    if (tx_valid_i === 1'b1) begin
      send_queue.push_back(flit);
      if (sender_credits > 0) begin
        sender_credits--;
      end
    end
    if (tx_crdrtn_i === 1'b1 && sender_credits > 0) begin
      sender_credits--;
    end

    // One flit a cycle over the hop, with the activation pair
    flit = IDLE_FORWARD;
    if (send_queue.size() > 0) begin
      flit = send_queue.pop_front();
      in_hop++;
    end
    flit.activereq    = tx_activereq_i;
    flit.activereqchk = tx_activereqchk_i;
    back              = IDLE_REVERSE;
    back.activeack    = rx_activeack_i;
    back.activeackchk = rx_activeackchk_i;
    back.deacthint    = rx_deacthint_i;
    forward_ring[write_ptr] = flit;
    reverse_ring[write_ptr] = back;
    read_fwd  = (write_ptr + MAX_LATENCY - (fwd_latency_i - 1)) % MAX_LATENCY;
    read_rev  = (write_ptr + MAX_LATENCY - (rev_latency_i - 1)) % MAX_LATENCY;
    arriving  = forward_ring[read_fwd];
    write_ptr = (write_ptr + 1) % MAX_LATENCY;

    // Receiver end: flits against the receiver's own grants, and every
    // unused credit returned once the sender has gone down
    if (arriving.valid === 1'b1) begin
      deliver_queue.push_back(arriving);
      in_hop--;
    end
    if (rx_crdgnt_i === 1'b1) begin
      receiver_credits++;
    end
    out          = IDLE_FORWARD;
    if (deliver_queue.size() > 0 && receiver_credits > 0) begin
      out = deliver_queue.pop_front();
      receiver_credits--;
    end else if (arriving.activereq !== 1'b1 && deliver_queue.size() == 0
                 && receiver_credits > 0) begin
      out.crdrtn    = 1'b1;
      out.crdrtnchk = 1'b0;
      receiver_credits--;
    end
    out.activereq    = arriving.activereq || (deliver_queue.size() > 0);
    out.activereqchk = ~out.activereq;
    forward_out <= out;
    update_request(out);

    // Grants to the sender from the buffer space of this end
    local_crdgnt <= 1'b0;
    if (tx_activereq_i === 1'b1 && reverse_out.activeack === 1'b1 && sender_credits < 15
        && send_queue.size() + in_hop + deliver_queue.size() + sender_credits < LL_DEPTH) begin
      local_crdgnt <= 1'b1;
      sender_credits++;
    end
    back           = reverse_ring[read_rev];
    back.activeack = back.activeack || (sender_credits != 0 && tx_activereq_i !== 1'b1);
    back.activeackchk = ~back.activeack;
    reverse_out <= back;
  endtask

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    forward_t    flit;
    reverse_t    back;
    int unsigned read_fwd;
    int unsigned read_rev;

    flit.valid        = tx_valid_i;
    flit.validchk     = tx_validchk_i;
    flit.data         = tx_data_i;
    flit.datachk      = tx_datachk_i;
    flit.cntl         = tx_cntl_i;
    flit.cntlchk      = tx_cntlchk_i;
    flit.crdrtn       = tx_crdrtn_i;
    flit.crdrtnchk    = tx_crdrtnchk_i;
    flit.activereq    = tx_activereq_i;
    flit.activereqchk = tx_activereqchk_i;
    back.crdgnt       = rx_crdgnt_i;
    back.crdgntchk    = rx_crdgntchk_i;
    back.activeack    = rx_activeack_i;
    back.activeackchk = rx_activeackchk_i;
    back.deacthint    = rx_deacthint_i;

    if (clear_i) begin
      for (int i = 0; i < MAX_LATENCY; i++) begin
        forward_ring[i] = IDLE_FORWARD;
        reverse_ring[i] = IDLE_REVERSE;
      end
      write_ptr     = 0;
      fault_done    = 1'b0;
      fault_count_o <= 0;
      req_target    = 1'b0;
      chk_target    = 1'b1;
      req_wait      = 0;
      chk_wait      = 0;
      req_out       <= 1'b0;
      chk_out       <= 1'b1;
      parser.clear();
      forward_out   <= IDLE_FORWARD;
      reverse_out   <= IDLE_REVERSE;
      send_queue.delete();
      deliver_queue.delete();
      in_hop           = 0;
      sender_credits   = 0;
      receiver_credits = 0;
      local_crdgnt     <= 1'b0;
    end else if (link_layer) begin
      link_layer_cycle();
    end else begin
      take_flit(flit);

      forward_ring[write_ptr] = flit;
      reverse_ring[write_ptr] = back;
      read_fwd = (write_ptr + MAX_LATENCY - (fwd_latency_i - 1)) % MAX_LATENCY;
      read_rev = (write_ptr + MAX_LATENCY - (rev_latency_i - 1)) % MAX_LATENCY;
      forward_out <= forward_ring[read_fwd];
      reverse_out <= reverse_ring[read_rev];
      write_ptr = (write_ptr + 1) % MAX_LATENCY;

      update_request(forward_out);
    end
  end

  // The pair moves a random 0 to 3 cycles late, the check bit up to one
  // cycle apart from REQ, as two bits through one synchronizer would.
  task automatic update_request(forward_t wire_out);
    int unsigned base;
    if (wire_out.activereq != req_target || wire_out.activereqchk != chk_target) begin
      base = rand_range(0, 3);
      if (wire_out.activereq != req_target) begin
        req_target = wire_out.activereq;
        req_wait   = base + 1;
      end
      if (wire_out.activereqchk != chk_target) begin
        chk_target = wire_out.activereqchk;
        chk_wait   = base + rand_range(0, 2);
      end
    end
    if (req_wait == 0) begin
      req_out <= req_target;
    end else begin
      req_wait--;
    end
    if (chk_wait == 0) begin
      chk_out <= chk_target;
    end else begin
      chk_wait--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign rx_valid_o        = forward_out.valid;
  assign rx_validchk_o     = forward_out.validchk;
  assign rx_data_o         = forward_out.data;
  assign rx_datachk_o      = forward_out.datachk;
  assign rx_cntl_o         = forward_out.cntl;
  assign rx_cntlchk_o      = forward_out.cntlchk;
  assign rx_crdrtn_o       = forward_out.crdrtn;
  assign rx_crdrtnchk_o    = forward_out.crdrtnchk;
  assign rx_activereq_o    = req_out;
  assign rx_activereqchk_o = chk_out;

  assign tx_crdgnt_o       = link_layer ? local_crdgnt : reverse_out.crdgnt;
  assign tx_crdgntchk_o    = link_layer ? !local_crdgnt : reverse_out.crdgntchk;
  assign tx_activeack_o    = reverse_out.activeack;
  assign tx_activeackchk_o = reverse_out.activeackchk;
  assign tx_deacthint_o    = reverse_out.deacthint;

endmodule
