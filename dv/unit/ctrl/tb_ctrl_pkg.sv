// =============================================================================
// tb_ctrl_pkg.sv : register header access for the control testbenches
// =============================================================================

package tb_ctrl_pkg;

  // ===========================================================================
  // Register header values
  // ===========================================================================

  // Values of include/tsy_scb_regs.h by macro name without its prefix, an
  // offset that repeats per port or record as a base and a stride. The table
  // was made from the header once. It is kept in the package, not read through
  // DPI, so that the simulator can cache the plane builds, and tb_ctrl_regs
  // compares every entry with the header itself.
  localparam int unsigned REGS_ENTRIES = 217;

  function automatic void regs_entry(int unsigned entry, output string name,
                                     output int unsigned base, output int unsigned stride);
    name   = "";
    base   = 0;
    stride = 0;
    unique case (entry)
      0:   begin name = "WINDOW_BYTES";                      base = 'h1000; end
      1:   begin name = "NUM_PORTS";                         base = 'h3; end
      2:   begin name = "PORT_STRIDE";                       base = 'h10; end
      3:   begin name = "NUM_ERR_RECORDS";                   base = 'h2; end
      4:   begin name = "ERR_STRIDE";                        base = 'h20; end
      5:   begin name = "ID_OFFSET";                         base = 'h0; end
      6:   begin name = "CONFIG_OFFSET";                     base = 'h4; end
      7:   begin name = "MESH_NODE_OFFSET";                  base = 'h8; end
      8:   begin name = "DOMAIN_CTL_OFFSET";                 base = 'h10; end
      9:   begin name = "DOMAIN_STATUS_OFFSET";              base = 'h14; end
      10:  begin name = "REQ_TIMEOUT_OFFSET";                base = 'h18; end
      11:  begin name = "TC_WAY_LIMIT_OFFSET";               base = 'h1C; end
      12:  begin name = "LINK_CFG_OFFSET";                   base = 'h20; end
      13:  begin name = "DEACT_TIMEOUT_OFFSET";              base = 'h24; end
      14:  begin name = "ERR0_STATUS_OFFSET";                base = 'h200; end
      15:  begin name = "ERR0_INFO_OFFSET";                  base = 'h204; end
      16:  begin name = "ERR0_ADDR_LO_OFFSET";               base = 'h208; end
      17:  begin name = "ERR0_ADDR_HI_OFFSET";               base = 'h20C; end
      18:  begin name = "ERR0_COUNT_OFFSET";                 base = 'h210; end
      19:  begin name = "ERR1_STATUS_OFFSET";                base = 'h220; end
      20:  begin name = "ERR1_INFO_OFFSET";                  base = 'h224; end
      21:  begin name = "ERR1_ADDR_LO_OFFSET";               base = 'h228; end
      22:  begin name = "ERR1_ADDR_HI_OFFSET";               base = 'h22C; end
      23:  begin name = "ERR1_COUNT_OFFSET";                 base = 'h230; end
      24:  begin name = "IRQ_ENABLE_OFFSET";                 base = 'h240; end
      25:  begin name = "IRQ_STATUS_OFFSET";                 base = 'h244; end
      26:  begin name = "CNT_RETRIES_OFFSET";                base = 'h340; end
      27:  begin name = "CNT_ESCALATIONS_OFFSET";            base = 'h344; end
      28:  begin name = "CNT_RECALLS_OFFSET";                base = 'h348; end
      29:  begin name = "CNT_CTL_OFFSET";                    base = 'h34C; end
      30:  begin name = "ID_RESET";                          base = 'h53430100; end
      31:  begin name = "CONFIG_RESET";                      base = 'hF0F0000; end
      32:  begin name = "MESH_NODE_RESET";                   base = 'h312010; end
      33:  begin name = "DOMAIN_CTL_RESET";                  base = 'h0; end
      34:  begin name = "DOMAIN_STATUS_RESET";               base = 'h0; end
      35:  begin name = "REQ_TIMEOUT_RESET";                 base = 'h3E8; end
      36:  begin name = "TC_WAY_LIMIT_RESET";                base = 'h8; end
      37:  begin name = "LINK_CFG_RESET";                    base = 'h1020; end
      38:  begin name = "DEACT_TIMEOUT_RESET";               base = 'h1000; end
      39:  begin name = "LINK_CTL_RESET";                    base = 'h0; end
      40:  begin name = "LINK_STATUS_RESET";                 base = 'h202; end
      41:  begin name = "ERR_STATUS_RESET";                  base = 'h0; end
      42:  begin name = "ERR_INFO_RESET";                    base = 'h0; end
      43:  begin name = "ERR_ADDR_LO_RESET";                 base = 'h0; end
      44:  begin name = "ERR_ADDR_HI_RESET";                 base = 'h0; end
      45:  begin name = "ERR_COUNT_RESET";                   base = 'h0; end
      46:  begin name = "IRQ_ENABLE_RESET";                  base = 'h0; end
      47:  begin name = "IRQ_STATUS_RESET";                  base = 'h0; end
      48:  begin name = "CNT_RESET";                         base = 'h0; end
      49:  begin name = "CNT_CTL_RESET";                     base = 'h0; end
      50:  begin name = "ID_MINOR_SHIFT";                    base = 'h0; end
      51:  begin name = "ID_MINOR_MASK";                     base = 'hFF; end
      52:  begin name = "ID_MINOR_RESET";                    base = 'h0; end
      53:  begin name = "ID_MAJOR_SHIFT";                    base = 'h8; end
      54:  begin name = "ID_MAJOR_MASK";                     base = 'hFF00; end
      55:  begin name = "ID_MAJOR_RESET";                    base = 'h1; end
      56:  begin name = "ID_PART_SHIFT";                     base = 'h10; end
      57:  begin name = "ID_PART_MASK";                      base = 'hFFFF0000; end
      58:  begin name = "ID_PART_RESET";                     base = 'h5343; end
      59:  begin name = "CONFIG_SOCKET_SHIFT";               base = 'h0; end
      60:  begin name = "CONFIG_SOCKET_MASK";                base = 'h7; end
      61:  begin name = "CONFIG_PLANE_SHIFT";                base = 'h4; end
      62:  begin name = "CONFIG_PLANE_MASK";                 base = 'h30; end
      63:  begin name = "CONFIG_TC_LINES_LOG2_SHIFT";        base = 'h10; end
      64:  begin name = "CONFIG_TC_LINES_LOG2_MASK";         base = 'h1F0000; end
      65:  begin name = "CONFIG_TC_LINES_LOG2_RESET";        base = 'hF; end
      66:  begin name = "CONFIG_HF_LINES_LOG2_SHIFT";        base = 'h18; end
      67:  begin name = "CONFIG_HF_LINES_LOG2_MASK";         base = 'h1F000000; end
      68:  begin name = "CONFIG_HF_LINES_LOG2_RESET";        base = 'hF; end
      69:  begin name = "MESH_NODE_HOME_NODE_SHIFT";         base = 'h0; end
      70:  begin name = "MESH_NODE_HOME_NODE_MASK";          base = 'h7F; end
      71:  begin name = "MESH_NODE_HOME_NODE_RESET";         base = 'h10; end
      72:  begin name = "MESH_NODE_BRIDGE_NODE_SHIFT";       base = 'h8; end
      73:  begin name = "MESH_NODE_BRIDGE_NODE_MASK";        base = 'h7F00; end
      74:  begin name = "MESH_NODE_BRIDGE_NODE_RESET";       base = 'h20; end
      75:  begin name = "MESH_NODE_HOME_LSB_SHIFT";          base = 'h10; end
      76:  begin name = "MESH_NODE_HOME_LSB_MASK";           base = 'h3F0000; end
      77:  begin name = "MESH_NODE_HOME_LSB_RESET";          base = 'h31; end
      78:  begin name = "DOMAIN_CTL_JOIN_REQ_SHIFT";         base = 'h0; end
      79:  begin name = "DOMAIN_CTL_JOIN_REQ_MASK";          base = 'h1; end
      80:  begin name = "DOMAIN_CTL_JOIN_REQ_RESET";         base = 'h0; end
      81:  begin name = "DOMAIN_CTL_QUIESCE_REQ_SHIFT";      base = 'h1; end
      82:  begin name = "DOMAIN_CTL_QUIESCE_REQ_MASK";       base = 'h2; end
      83:  begin name = "DOMAIN_CTL_QUIESCE_REQ_RESET";      base = 'h0; end
      84:  begin name = "DOMAIN_STATUS_JOIN_ACK_SHIFT";      base = 'h0; end
      85:  begin name = "DOMAIN_STATUS_JOIN_ACK_MASK";       base = 'h1; end
      86:  begin name = "DOMAIN_STATUS_JOIN_ACK_RESET";      base = 'h0; end
      87:  begin name = "DOMAIN_STATUS_IDLE_SHIFT";          base = 'h1; end
      88:  begin name = "DOMAIN_STATUS_IDLE_MASK";           base = 'h2; end
      89:  begin name = "DOMAIN_STATUS_IDLE_RESET";          base = 'h0; end
      90:  begin name = "REQ_TIMEOUT_CYCLES_SHIFT";          base = 'h0; end
      91:  begin name = "REQ_TIMEOUT_CYCLES_MASK";           base = 'hFFFF; end
      92:  begin name = "REQ_TIMEOUT_CYCLES_RESET";          base = 'h3E8; end
      93:  begin name = "TC_WAY_LIMIT_WAYS_SHIFT";           base = 'h0; end
      94:  begin name = "TC_WAY_LIMIT_WAYS_MASK";            base = 'h1F; end
      95:  begin name = "TC_WAY_LIMIT_WAYS_RESET";           base = 'h8; end
      96:  begin name = "TC_WAY_LIMIT_WAYS_MIN";             base = 'h1; end
      97:  begin name = "TC_WAY_LIMIT_WAYS_MAX";             base = 'h10; end
      98:  begin name = "LINK_CFG_CRD_IDLE_SHIFT";           base = 'h0; end
      99:  begin name = "LINK_CFG_CRD_IDLE_MASK";            base = 'hFF; end
      100: begin name = "LINK_CFG_CRD_IDLE_RESET";           base = 'h20; end
      101: begin name = "LINK_CFG_REQ_STARVE_SHIFT";         base = 'h8; end
      102: begin name = "LINK_CFG_REQ_STARVE_MASK";          base = 'hFF00; end
      103: begin name = "LINK_CFG_REQ_STARVE_RESET";         base = 'h10; end
      104: begin name = "DEACT_TIMEOUT_CYCLES_SHIFT";        base = 'h0; end
      105: begin name = "DEACT_TIMEOUT_CYCLES_MASK";         base = 'hFFFF; end
      106: begin name = "DEACT_TIMEOUT_CYCLES_RESET";        base = 'h1000; end
      107: begin name = "LINK_CTL_LINK_EN_SHIFT";            base = 'h0; end
      108: begin name = "LINK_CTL_LINK_EN_MASK";             base = 'h1; end
      109: begin name = "LINK_CTL_LINK_EN_RESET";            base = 'h0; end
      110: begin name = "LINK_CTL_LINK_REQ_SHIFT";           base = 'h1; end
      111: begin name = "LINK_CTL_LINK_REQ_MASK";            base = 'h2; end
      112: begin name = "LINK_CTL_LINK_REQ_RESET";           base = 'h0; end
      113: begin name = "LINK_CTL_LINK_UP_SHIFT";            base = 'h2; end
      114: begin name = "LINK_CTL_LINK_UP_MASK";             base = 'h4; end
      115: begin name = "LINK_CTL_LINK_UP_RESET";            base = 'h0; end
      116: begin name = "LINK_CTL_DEACT_HINT_SHIFT";         base = 'h3; end
      117: begin name = "LINK_CTL_DEACT_HINT_MASK";          base = 'h8; end
      118: begin name = "LINK_CTL_DEACT_HINT_RESET";         base = 'h0; end
      119: begin name = "LINK_STATUS_LINK_ACK_SHIFT";        base = 'h0; end
      120: begin name = "LINK_STATUS_LINK_ACK_MASK";         base = 'h1; end
      121: begin name = "LINK_STATUS_LINK_ACK_RESET";        base = 'h0; end
      122: begin name = "LINK_STATUS_LINK_DOWN_SHIFT";       base = 'h1; end
      123: begin name = "LINK_STATUS_LINK_DOWN_MASK";        base = 'h2; end
      124: begin name = "LINK_STATUS_LINK_DOWN_RESET";       base = 'h1; end
      125: begin name = "LINK_STATUS_TX_STATE_SHIFT";        base = 'h4; end
      126: begin name = "LINK_STATUS_TX_STATE_MASK";         base = 'h30; end
      127: begin name = "LINK_STATUS_TX_STATE_RESET";        base = 'h0; end
      128: begin name = "LINK_STATUS_RX_STATE_SHIFT";        base = 'h6; end
      129: begin name = "LINK_STATUS_RX_STATE_MASK";         base = 'hC0; end
      130: begin name = "LINK_STATUS_RX_STATE_RESET";        base = 'h0; end
      131: begin name = "LINK_STATUS_PEER_DEACT_HINT_SHIFT"; base = 'h8; end
      132: begin name = "LINK_STATUS_PEER_DEACT_HINT_MASK";  base = 'h100; end
      133: begin name = "LINK_STATUS_PEER_DEACT_HINT_RESET"; base = 'h0; end
      134: begin name = "LINK_STATUS_RX_EMPTY_SHIFT";        base = 'h9; end
      135: begin name = "LINK_STATUS_RX_EMPTY_MASK";         base = 'h200; end
      136: begin name = "LINK_STATUS_RX_EMPTY_RESET";        base = 'h1; end
      137: begin name = "CXS_STOP";                          base = 'h0; end
      138: begin name = "CXS_ACTIVATE";                      base = 'h1; end
      139: begin name = "CXS_RUN";                           base = 'h2; end
      140: begin name = "CXS_DEACTIVATE";                    base = 'h3; end
      141: begin name = "ERR_STATUS_VALID_SHIFT";            base = 'h0; end
      142: begin name = "ERR_STATUS_VALID_MASK";             base = 'h1; end
      143: begin name = "ERR_STATUS_VALID_RESET";            base = 'h0; end
      144: begin name = "ERR_STATUS_OVERFLOW_SHIFT";         base = 'h1; end
      145: begin name = "ERR_STATUS_OVERFLOW_MASK";          base = 'h2; end
      146: begin name = "ERR_STATUS_OVERFLOW_RESET";         base = 'h0; end
      147: begin name = "ERR_STATUS_FATAL_SHIFT";            base = 'h2; end
      148: begin name = "ERR_STATUS_FATAL_MASK";             base = 'h4; end
      149: begin name = "ERR_STATUS_FATAL_RESET";            base = 'h0; end
      150: begin name = "ERR_STATUS_CODE_SHIFT";             base = 'h8; end
      151: begin name = "ERR_STATUS_CODE_MASK";              base = 'h1F00; end
      152: begin name = "ERR_STATUS_CODE_RESET";             base = 'h0; end
      153: begin name = "ERR_INFO_PORT_SHIFT";               base = 'h0; end
      154: begin name = "ERR_INFO_PORT_MASK";                base = 'h3; end
      155: begin name = "ERR_INFO_PORT_RESET";               base = 'h0; end
      156: begin name = "ERR_INFO_WAY_SHIFT";                base = 'h4; end
      157: begin name = "ERR_INFO_WAY_MASK";                 base = 'hF0; end
      158: begin name = "ERR_INFO_WAY_RESET";                base = 'h0; end
      159: begin name = "ERR_INFO_SET_SHIFT";                base = 'h8; end
      160: begin name = "ERR_INFO_SET_MASK";                 base = 'h7FF00; end
      161: begin name = "ERR_INFO_SET_RESET";                base = 'h0; end
      162: begin name = "ERR_INFO_BANK_SHIFT";               base = 'h14; end
      163: begin name = "ERR_INFO_BANK_MASK";                base = 'hF00000; end
      164: begin name = "ERR_INFO_BANK_RESET";               base = 'h0; end
      165: begin name = "ERR_ADDR_LO_ADDR_SHIFT";            base = 'h0; end
      166: begin name = "ERR_ADDR_LO_ADDR_MASK";             base = 'hFFFFFFFF; end
      167: begin name = "ERR_ADDR_LO_ADDR_RESET";            base = 'h0; end
      168: begin name = "ERR_ADDR_HI_ADDR_SHIFT";            base = 'h0; end
      169: begin name = "ERR_ADDR_HI_ADDR_MASK";             base = 'h3FFF; end
      170: begin name = "ERR_ADDR_HI_ADDR_RESET";            base = 'h0; end
      171: begin name = "ERR_COUNT_COUNT_SHIFT";             base = 'h0; end
      172: begin name = "ERR_COUNT_COUNT_MASK";              base = 'hFFFF; end
      173: begin name = "ERR_COUNT_COUNT_RESET";             base = 'h0; end
      174: begin name = "IRQ_ENABLE_ERR0_SHIFT";             base = 'h0; end
      175: begin name = "IRQ_ENABLE_ERR0_MASK";              base = 'h1; end
      176: begin name = "IRQ_ENABLE_ERR0_RESET";             base = 'h0; end
      177: begin name = "IRQ_ENABLE_ERR1_SHIFT";             base = 'h1; end
      178: begin name = "IRQ_ENABLE_ERR1_MASK";              base = 'h2; end
      179: begin name = "IRQ_ENABLE_ERR1_RESET";             base = 'h0; end
      180: begin name = "IRQ_STATUS_ERR0_SHIFT";             base = 'h0; end
      181: begin name = "IRQ_STATUS_ERR0_MASK";              base = 'h1; end
      182: begin name = "IRQ_STATUS_ERR0_RESET";             base = 'h0; end
      183: begin name = "IRQ_STATUS_ERR1_SHIFT";             base = 'h1; end
      184: begin name = "IRQ_STATUS_ERR1_MASK";              base = 'h2; end
      185: begin name = "IRQ_STATUS_ERR1_RESET";             base = 'h0; end
      186: begin name = "CNT_VALUE_SHIFT";                   base = 'h0; end
      187: begin name = "CNT_VALUE_MASK";                    base = 'hFFFFFFFF; end
      188: begin name = "CNT_CTL_ENABLE_SHIFT";              base = 'h0; end
      189: begin name = "CNT_CTL_ENABLE_MASK";               base = 'h1; end
      190: begin name = "CNT_CTL_ENABLE_RESET";              base = 'h0; end
      191: begin name = "ERR_CODE_CNTL_PARITY";              base = 'h1; end
      192: begin name = "ERR_CODE_CTRL_PARITY";              base = 'h2; end
      193: begin name = "ERR_CODE_HDR_PARITY";               base = 'h3; end
      194: begin name = "ERR_CODE_DATA_PARITY";              base = 'h4; end
      195: begin name = "ERR_CODE_END_ERROR";                base = 'h5; end
      196: begin name = "ERR_CODE_OUT_OF_SEQUENCE";          base = 'h6; end
      197: begin name = "ERR_CODE_DEACT_TIMEOUT";            base = 'h7; end
      198: begin name = "ERR_CODE_STORE_CORRECTED";          base = 'h8; end
      199: begin name = "ERR_CODE_STORE_HDR_UNCORRECTED";    base = 'h9; end
      200: begin name = "ERR_CODE_STORE_LINE_UNCORRECTED";   base = 'hA; end
      201: begin name = "ERR_CODE_ARRAY_CORRECTED";          base = 'hB; end
      202: begin name = "ERR_CODE_TC_UNCORRECTED";           base = 'hC; end
      203: begin name = "ERR_CODE_HF_UNCORRECTED";           base = 'hD; end
      204: begin name = "ERR_CODE_BAD_TOKENS";               base = 'h10; end
      205: begin name = "ERR_CODE_BAD_REQUEST";              base = 'h11; end
      206: begin name = "ERR_CODE_NOT_JOINED";               base = 'h12; end
      207: begin name = "LINK_CTL_OFFSET";                   base = 'h100;       stride = 'h10; end
      208: begin name = "LINK_STATUS_OFFSET";                base = 'h104;       stride = 'h10; end
      209: begin name = "ERR_STATUS_OFFSET";                 base = 'h200;       stride = 'h20; end
      210: begin name = "ERR_INFO_OFFSET";                   base = 'h204;       stride = 'h20; end
      211: begin name = "ERR_ADDR_LO_OFFSET";                base = 'h208;       stride = 'h20; end
      212: begin name = "ERR_ADDR_HI_OFFSET";                base = 'h20C;       stride = 'h20; end
      213: begin name = "ERR_COUNT_OFFSET";                  base = 'h210;       stride = 'h20; end
      214: begin name = "CNT_FLITS_OFFSET";                  base = 'h300;       stride = 'h10; end
      215: begin name = "CNT_BYTES_OFFSET";                  base = 'h304;       stride = 'h10; end
      216: begin name = "CNT_STALLS_OFFSET";                 base = 'h308;       stride = 'h10; end
      default: ;
    endcase
  endfunction

  int unsigned regs_base      [string];
  int unsigned regs_stride    [string];
  int unsigned header_missing = 0;

  function automatic void regs_load(); /*verilator no_inline_task*/
    string       name;
    int unsigned base;
    int unsigned stride;
    for (int unsigned entry = 0; entry < REGS_ENTRIES; entry++) begin
      regs_entry(entry, name, base, stride);
      regs_base[name]   = base;
      regs_stride[name] = stride;
    end
  endfunction

  function automatic int unsigned hdr(string name, int index = 0); /*verilator no_inline_task*/
    if (regs_base.size() == 0) begin
      regs_load();
    end
    if (!regs_base.exists(name)) begin
      $error("register header has no value %s", name);
      header_missing++;
      return 0;
    end
    return regs_base[name] + regs_stride[name] * index;
  endfunction

  // Fields by their mask, whose lowest set bit is the shift
  function automatic int unsigned mask_shift(int unsigned mask);
    for (int i = 0; i < 32; i++) begin
      if (mask[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned mget(int unsigned word, int unsigned mask);
    return (word & mask) >> mask_shift(mask);
  endfunction

  function automatic int unsigned mput(int unsigned word, int unsigned mask, int unsigned value);
    return (word & ~mask) | ((value << mask_shift(mask)) & mask);
  endfunction

  function automatic int unsigned strobe_bytes(int unsigned strobe);
    int unsigned mask;
    mask = 0;
    for (int i = 0; i < 4; i++) begin
      if (strobe[i]) begin
        mask |= 32'hFF << (8 * i);
      end
    end
    return mask;
  endfunction

endpackage
