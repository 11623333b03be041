// =============================================================================
// tb_model_recall.sv : reference model on recalls and persistent order
// =============================================================================

module tb_model_recall;

  import tsy_pkg::*;
  import plane_pkg::*;

  `include "plane_agents.svh"

  localparam int unsigned HOME   = 0;
  localparam int unsigned SETTLE = 200;

  plane_ref_model ref_model;
  int unsigned    next_txn;

  // ===========================================================================
  // Packets seen at the pins
  // ===========================================================================

  function automatic tsy_pkt_t packet(tsy_op_e opcode, tsy_cls_e cls, int unsigned src, int unsigned dst,
                                      logic [LINE_ADDR_W-1:0] addr);
    tsy_pkt_t pkt;
    pkt            = '0;
    pkt.hdr.opcode = opcode;
    pkt.hdr.cls    = cls;
    pkt.hdr.src    = SOCKET_W'(src);
    pkt.hdr.dst    = SOCKET_W'(dst);
    pkt.hdr.addr   = addr;
    return pkt;
  endfunction

  task automatic wait_cycles(int unsigned count);
    cycle += count;
  endtask

  // A broadcast leaves on every port and reaches every other socket once
  task automatic broadcast(tsy_pkt_t pkt);
    int unsigned src;
    src          = pkt.hdr.src;
    pkt.hdr.bcast = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ref_model.observe_packet(src, p, 1'b1, pkt);
    end
    wait_cycles(5);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (s != int'(src)) begin
        ref_model.observe_packet(s, 0, 1'b0, pkt);
      end
    end
    wait_cycles(5);
  endtask

  task automatic persistent(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, bit activate, int unsigned slot,
                            bit write);
    tsy_pkt_t pkt;
    pkt            = packet(activate ? OP_PACT : OP_PDEACT, CLS_PER, socket, 0, addr);
    pkt.hdr.pslot  = 3'(slot);
    pkt.hdr.pwrite = write;
    broadcast(pkt);
  endtask

  task automatic tokens(int unsigned src, int unsigned dst, logic [LINE_ADDR_W-1:0] addr, tsy_cls_e cls,
                        int unsigned count, bit owner);
    tsy_pkt_t pkt;
    pkt              = packet(OP_TOKENS, cls, src, dst, addr);
    pkt.hdr.tokens   = 4'(count);
    pkt.hdr.owner    = owner;
    pkt.hdr.has_data = owner;
    pkt.data         = ref_model.line_of(addr).value;
    ref_model.observe_packet(src, 0, 1'b1, pkt);
    wait_cycles(5);
    ref_model.observe_packet(dst, 0, 1'b0, pkt);
    wait_cycles(5);
  endtask

  // One token of the line, held with a shared copy at `socket`
  task automatic share(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
    tokens(HOME, socket, addr, CLS_RSP, 1, 1'b0);
    ref_model.copy_granted(socket, 0, addr, MST_SC, 1'b1, ref_model.line_of(addr).value);
  endtask

  // The copy leaves and the token goes to `dst`
  task automatic give_back(int unsigned socket, int unsigned dst, logic [LINE_ADDR_W-1:0] addr, tsy_cls_e cls);
    ref_model.copy_left(socket, 0, addr, MST_I);
    tokens(socket, dst, addr, cls, 1, 1'b0);
  endtask

  // A recall of the line in `slot`, answered by the one sharer
  task automatic recall(logic [LINE_ADDR_W-1:0] addr, int unsigned sharer, int unsigned slot);
    share(sharer, addr);
    persistent(HOME, addr, 1'b1, slot, 1'b1);
    wait_cycles(SETTLE);
    give_back(sharer, HOME, addr, CLS_RSP);
    persistent(HOME, addr, 1'b0, slot, 1'b1);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Each planted fault starts from a new model, so no fault leaves state
  // that another one is reported for
  function void fresh_model();
    ref_model           = new();
    ref_model.table_lag = SETTLE / 2;
  endfunction

  task automatic expect_count(string name, longint unsigned seen, longint unsigned expected);
    check(seen == expected, SRC_TB, $sformatf("%s: %0d, expected %0d", name, seen, expected));
  endtask

  // A planted fault must be reported by the model, which only counts it
  // while expect_fault is set
  task automatic expect_detection(string name, int unsigned earlier);
    expect_fault = 0;
    check(ref_detections > earlier, SRC_TB, $sformatf("%s: not reported by the model", name));
  endtask

  task run_cases();
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            earlier;
    mflit_t                 flit;

    // Recall in the recall entry
    recall(make_addr(HOME, 1, 0), 3, PT_RECALL_SLOT);
    expect_count("recalls after a recall in the recall entry", ref_model.recalled[HOME], 1);

    // Recall in a miss slot while the recall entry is busy with another line
    share(5, make_addr(HOME, 2, 0));
    persistent(HOME, make_addr(HOME, 2, 0), 1'b1, PT_RECALL_SLOT, 1'b1);
    recall(make_addr(HOME, 3, 0), 6, 2);
    wait_cycles(SETTLE);
    give_back(5, HOME, make_addr(HOME, 2, 0), CLS_RSP);
    persistent(HOME, make_addr(HOME, 2, 0), 1'b0, PT_RECALL_SLOT, 1'b1);
    expect_count("recalls after a recall in slot 2", ref_model.recalled[HOME], 3);
    expect_count("escalations after the recalls", ref_model.escalated[HOME], 0);
    expect_count("cp_recall_other_slot", ref_model.cover_count["cp_recall_other_slot"], 1);

    // An escalated home snoop in slot 1 is no recall, and after its grant a
    // recall of the same line in slot 1 is
    line = make_addr(HOME, 4, 0);
    share(7, line);
    next_txn = 9;
    flit     = snp_flit(HOME_NODE, BRIDGE_NODE, next_txn, MSNP_HOME_UNIQUE, line);
    ref_model.observe_mesh(HOME, CH_SNP, DIR_TO_BRIDGE, flit);
    broadcast(packet(OP_GETM, CLS_REQ, HOME, 0, line));
    wait_cycles(SETTLE);
    persistent(HOME, line, 1'b1, 1, 1'b1);
    wait_cycles(SETTLE);
    give_back(7, HOME, line, CLS_RSP);
    persistent(HOME, line, 1'b0, 1, 1'b1);
    flit = rsp_flit(BRIDGE_NODE, HOME_NODE, next_txn, MRSP_SNP_RESP, MST_UC, 1'b0);
    ref_model.observe_mesh(HOME, CH_RSP, DIR_FROM_BRIDGE, flit);
    expect_count("escalations after the home snoop", ref_model.escalated[HOME], 1);
    expect_count("recalls after the home snoop", ref_model.recalled[HOME], 3);
    wait_cycles(SETTLE);
    recall(line, 2, 1);
    expect_count("recalls after the recall in slot 1", ref_model.recalled[HOME], 4);

    // A home snoop that waits while another socket's persistent request
    // holds its line skips the transient attempts, and its OP_PACT is still
    // an escalation after that request has ended
    line = make_addr(HOME, 11, 0);
    share(4, line);
    persistent(5, line, 1'b1, 0, 1'b1);
    next_txn = 10;
    flit     = snp_flit(HOME_NODE, BRIDGE_NODE, next_txn, MSNP_HOME_UNIQUE, line);
    ref_model.observe_mesh(HOME, CH_SNP, DIR_TO_BRIDGE, flit);
    persistent(5, line, 1'b0, 0, 1'b1);
    wait_cycles(SETTLE);
    persistent(HOME, line, 1'b1, 0, 1'b1);
    wait_cycles(SETTLE);
    give_back(4, HOME, line, CLS_RSP);
    persistent(HOME, line, 1'b0, 0, 1'b1);
    flit = rsp_flit(BRIDGE_NODE, HOME_NODE, next_txn, MRSP_SNP_RESP, MST_UC, 1'b0);
    ref_model.observe_mesh(HOME, CH_RSP, DIR_FROM_BRIDGE, flit);
    expect_count("escalations after a snoop with no transient attempt", ref_model.escalated[HOME], 2);
    expect_count("recalls after a snoop with no transient attempt", ref_model.recalled[HOME], 4);

    // The recall entry and two miss slots recall at once
    for (int k = 0; k < 3; k++) begin
      share(1 + k, make_addr(HOME, 12 + k, 0));
    end
    persistent(HOME, make_addr(HOME, 12, 0), 1'b1, PT_RECALL_SLOT, 1'b1);
    persistent(HOME, make_addr(HOME, 13, 0), 1'b1, 0, 1'b1);
    persistent(HOME, make_addr(HOME, 14, 0), 1'b1, 3, 1'b1);
    wait_cycles(SETTLE);
    for (int k = 0; k < 3; k++) begin
      give_back(1 + k, HOME, make_addr(HOME, 12 + k, 0), CLS_RSP);
    end
    persistent(HOME, make_addr(HOME, 12, 0), 1'b0, PT_RECALL_SLOT, 1'b1);
    persistent(HOME, make_addr(HOME, 13, 0), 1'b0, 0, 1'b1);
    persistent(HOME, make_addr(HOME, 14, 0), 1'b0, 3, 1'b1);
    expect_count("recalls after three at once", ref_model.recalled[HOME], 7);
    expect_count("escalations after three recalls at once", ref_model.escalated[HOME], 2);

    // A home snoop still open when a recall's OP_PACT leaves meets the
    // recall entry and is retried, so the OP_PACT is a recall
    line = make_addr(HOME, 18, 0);
    share(3, line);
    persistent(HOME, make_addr(HOME, 19, 0), 1'b1, PT_RECALL_SLOT, 1'b1);
    next_txn = 11;
    flit     = snp_flit(HOME_NODE, BRIDGE_NODE, next_txn, MSNP_HOME_UNIQUE, line);
    ref_model.observe_mesh(HOME, CH_SNP, DIR_TO_BRIDGE, flit);
    persistent(HOME, line, 1'b1, 1, 1'b1);
    flit = rsp_flit(BRIDGE_NODE, HOME_NODE, next_txn, MRSP_RETRY, MST_I, 1'b0);
    ref_model.observe_mesh(HOME, CH_RSP, DIR_FROM_BRIDGE, flit);
    wait_cycles(SETTLE);
    give_back(3, HOME, line, CLS_RSP);
    persistent(HOME, line, 1'b0, 1, 1'b1);
    persistent(HOME, make_addr(HOME, 19, 0), 1'b0, PT_RECALL_SLOT, 1'b1);
    flit = snp_flit(HOME_NODE, BRIDGE_NODE, next_txn, MSNP_HOME_UNIQUE, line);
    ref_model.observe_mesh(HOME, CH_SNP, DIR_TO_BRIDGE, flit);
    flit = rsp_flit(BRIDGE_NODE, HOME_NODE, next_txn, MRSP_SNP_RESP, MST_UC, 1'b0);
    ref_model.observe_mesh(HOME, CH_RSP, DIR_FROM_BRIDGE, flit);
    expect_count("recalls after a recall that met an open home snoop", ref_model.recalled[HOME], 9);
    expect_count("escalations after a recall that met an open home snoop", ref_model.escalated[HOME], 2);

    // Tokens go to the lowest socket's persistent request
    line = make_addr(HOME, 5, 0);
    share(6, line);
    persistent(4, line, 1'b1, 0, 1'b1);
    persistent(2, line, 1'b1, 3, 1'b1);
    wait_cycles(SETTLE);
    give_back(6, 2, line, CLS_RSP);
    expect_count("cp_tokens_to_lowest", ref_model.cover_count["cp_tokens_to_lowest"], 1);
    ref_model.copy_left(2, 0, line, MST_I);
    tokens(2, HOME, line, CLS_WB, 1, 1'b0);
    persistent(2, line, 1'b0, 3, 1'b1);
    persistent(4, line, 1'b0, 0, 1'b1);

    // A response that reaches the home after its own request has ended
    line = make_addr(HOME, 10, 0);
    share(3, line);
    give_back(3, HOME, line, CLS_RSP);
    expect_count("cp_late_response_home", ref_model.cover_count["cp_late_response_home"], 1);

    wait_cycles(SETTLE);
    ref_model.drain_check();
    check(error_count == 0, SRC_TB, "the model reported an error on a legal sequence");
    ref_model.report_cover("tb_model_recall");

    // Planted faults
    // Tokens to a socket other than the lowest active one
    fresh_model();
    line   = make_addr(HOME, 6, 0);
    earlier = ref_detections;
    share(6, line);
    persistent(4, line, 1'b1, 0, 1'b1);
    persistent(2, line, 1'b1, 3, 1'b1);
    wait_cycles(SETTLE);
    expect_fault = 1;
    give_back(6, 4, line, CLS_RSP);
    expect_detection("tokens to socket 4 under the active request of socket 2", earlier);

    // A second recall of a line while its first runs
    fresh_model();
    line   = make_addr(HOME, 7, 0);
    earlier = ref_detections;
    share(3, line);
    persistent(HOME, line, 1'b1, PT_RECALL_SLOT, 1'b1);
    expect_fault = 1;
    persistent(HOME, line, 1'b1, 2, 1'b1);
    expect_detection("second recall of one line", earlier);

    // A recall that reads
    fresh_model();
    line   = make_addr(HOME, 8, 0);
    earlier = ref_detections;
    expect_fault = 1;
    persistent(HOME, line, 1'b1, PT_RECALL_SLOT, 1'b0);
    expect_detection("recall as a persistent read", earlier);

    // A recall whose tokens do not all come home
    fresh_model();
    line   = make_addr(HOME, 9, 0);
    earlier = ref_detections;
    share(5, line);
    expect_fault = 1;
    persistent(HOME, line, 1'b1, 2, 1'b1);
    persistent(HOME, line, 1'b0, 2, 1'b1);
    expect_detection("recall ending with a token away", earlier);

    // A third recall in a miss slot
    fresh_model();
    earlier = ref_detections;
    for (int k = 0; k < 3; k++) begin
      share(1 + k, make_addr(HOME, 15 + k, 0));
    end
    persistent(HOME, make_addr(HOME, 15, 0), 1'b1, 0, 1'b1);
    persistent(HOME, make_addr(HOME, 16, 0), 1'b1, 1, 1'b1);
    expect_fault = 1;
    persistent(HOME, make_addr(HOME, 17, 0), 1'b1, 2, 1'b1);
    expect_detection("third recall in a miss slot", earlier);
  endtask

  initial begin
    cycle        = 1;
    expect_fault = 0;
    fresh_model();
    run_cases();
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED checks=%0d", check_count);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", error_count, check_count);
    end
    $finish;
  end

endmodule
