// =============================================================================
// plane_scb.sv : bridge of the plane tests at their array sizes
// =============================================================================

module plane_scb
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_ctrl_pkg::*;
  import tsy_coh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Straps and interrupt
    input  logic [SOCKET_W-1:0] socket_id_i,
    input  logic [ PLANE_W-1:0] plane_id_i,
    output logic                irq_o,

    // Mesh receive channels
    input  logic      mesh_rx_req_valid_i,
    input  tsy_mreq_t mesh_rx_req_flit_i,
    output logic      mesh_rx_req_crd_o,
    input  logic      mesh_rx_rsp_valid_i,
    input  tsy_mrsp_t mesh_rx_rsp_flit_i,
    output logic      mesh_rx_rsp_crd_o,
    input  logic      mesh_rx_snp_valid_i,
    input  tsy_msnp_t mesh_rx_snp_flit_i,
    output logic      mesh_rx_snp_crd_o,
    input  logic      mesh_rx_dat_valid_i,
    input  tsy_mdat_t mesh_rx_dat_flit_i,
    output logic      mesh_rx_dat_crd_o,

    // Mesh transmit channels
    output logic      mesh_tx_req_valid_o,
    output tsy_mreq_t mesh_tx_req_flit_o,
    input  logic      mesh_tx_req_crd_i,
    output logic      mesh_tx_rsp_valid_o,
    output tsy_mrsp_t mesh_tx_rsp_flit_o,
    input  logic      mesh_tx_rsp_crd_i,
    output logic      mesh_tx_snp_valid_o,
    output tsy_msnp_t mesh_tx_snp_flit_o,
    input  logic      mesh_tx_snp_crd_i,
    output logic      mesh_tx_dat_valid_o,
    output tsy_mdat_t mesh_tx_dat_flit_o,
    input  logic      mesh_tx_dat_crd_i,

    // CXS ports, one element per link
    output logic [NUM_PORTS-1:0]                    cxs_tx_valid_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_validchk_o,
    output logic [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_tx_data_o,
    output logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_tx_datachk_o,
    output logic [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_tx_cntl_o,
    output logic [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_tx_cntlchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_crdgnt_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_crdgntchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_tx_crdrtn_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_crdrtnchk_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_activereq_o,
    output logic [NUM_PORTS-1:0]                    cxs_tx_activereqchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_activeack_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_activeackchk_i,
    input  logic [NUM_PORTS-1:0]                    cxs_tx_deacthint_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_valid_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_validchk_i,
    input  logic [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_rx_data_i,
    input  logic [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_rx_datachk_i,
    input  logic [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_rx_cntl_i,
    input  logic [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_rx_cntlchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_rx_crdgnt_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_crdgntchk_o,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_crdrtn_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_crdrtnchk_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_activereq_i,
    input  logic [NUM_PORTS-1:0]                    cxs_rx_activereqchk_i,
    output logic [NUM_PORTS-1:0]                    cxs_rx_activeack_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_activeackchk_o,
    output logic [NUM_PORTS-1:0]                    cxs_rx_deacthint_o,

    // APB completer
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Backdoor of the error tests, tied low elsewhere
    input  logic        tc_flip_i,
    input  logic        hf_flip_i,
    input  logic [31:0] tag_flip_bank_i,
    input  logic [31:0] tag_flip_set_i,
    input  logic        rx_flip_i,
    input  logic [31:0] rx_flip_port_i,
    input  logic        rx_flip_line_i,
    input  logic [31:0] flip_mask_i,
    output logic [31:0] rx_flip_count_o,

    // Probes of the throughput report
    output logic                                   probe_retry_o,
    output logic [  HF_BANKS-1:0]                  probe_full_o,
    output logic [  HF_BANKS-1:0]                  probe_set_busy_o,
    output logic [  HF_BANKS-1:0][LINE_ADDR_W-1:0] probe_full_line_o,
    output logic [HF_NUM_REQ-1:0]                  probe_port_full_o,
    output logic                                   probe_lost_o,
    output logic                                   probe_table_resend_o
);

  // No parameters, so the simulator can build it once for all eight bridges
  tsy_scb #(
      .TC_LINES_INST(4096),
      .HF_LINES_INST(4096)
  ) u_scb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .plane_id_i           (plane_id_i),
      .irq_o                (irq_o),
      .mesh_rx_req_valid_i  (mesh_rx_req_valid_i),
      .mesh_rx_req_flit_i   (mesh_rx_req_flit_i),
      .mesh_rx_req_crd_o    (mesh_rx_req_crd_o),
      .mesh_rx_rsp_valid_i  (mesh_rx_rsp_valid_i),
      .mesh_rx_rsp_flit_i   (mesh_rx_rsp_flit_i),
      .mesh_rx_rsp_crd_o    (mesh_rx_rsp_crd_o),
      .mesh_rx_snp_valid_i  (mesh_rx_snp_valid_i),
      .mesh_rx_snp_flit_i   (mesh_rx_snp_flit_i),
      .mesh_rx_snp_crd_o    (mesh_rx_snp_crd_o),
      .mesh_rx_dat_valid_i  (mesh_rx_dat_valid_i),
      .mesh_rx_dat_flit_i   (mesh_rx_dat_flit_i),
      .mesh_rx_dat_crd_o    (mesh_rx_dat_crd_o),
      .mesh_tx_req_valid_o  (mesh_tx_req_valid_o),
      .mesh_tx_req_flit_o   (mesh_tx_req_flit_o),
      .mesh_tx_req_crd_i    (mesh_tx_req_crd_i),
      .mesh_tx_rsp_valid_o  (mesh_tx_rsp_valid_o),
      .mesh_tx_rsp_flit_o   (mesh_tx_rsp_flit_o),
      .mesh_tx_rsp_crd_i    (mesh_tx_rsp_crd_i),
      .mesh_tx_snp_valid_o  (mesh_tx_snp_valid_o),
      .mesh_tx_snp_flit_o   (mesh_tx_snp_flit_o),
      .mesh_tx_snp_crd_i    (mesh_tx_snp_crd_i),
      .mesh_tx_dat_valid_o  (mesh_tx_dat_valid_o),
      .mesh_tx_dat_flit_o   (mesh_tx_dat_flit_o),
      .mesh_tx_dat_crd_i    (mesh_tx_dat_crd_i),
      .cxs_tx_valid_o       (cxs_tx_valid_o),
      .cxs_tx_validchk_o    (cxs_tx_validchk_o),
      .cxs_tx_data_o        (cxs_tx_data_o),
      .cxs_tx_datachk_o     (cxs_tx_datachk_o),
      .cxs_tx_cntl_o        (cxs_tx_cntl_o),
      .cxs_tx_cntlchk_o     (cxs_tx_cntlchk_o),
      .cxs_tx_crdgnt_i      (cxs_tx_crdgnt_i),
      .cxs_tx_crdgntchk_i   (cxs_tx_crdgntchk_i),
      .cxs_tx_crdrtn_o      (cxs_tx_crdrtn_o),
      .cxs_tx_crdrtnchk_o   (cxs_tx_crdrtnchk_o),
      .cxs_tx_activereq_o   (cxs_tx_activereq_o),
      .cxs_tx_activereqchk_o(cxs_tx_activereqchk_o),
      .cxs_tx_activeack_i   (cxs_tx_activeack_i),
      .cxs_tx_activeackchk_i(cxs_tx_activeackchk_i),
      .cxs_tx_deacthint_i   (cxs_tx_deacthint_i),
      .cxs_rx_valid_i       (cxs_rx_valid_i),
      .cxs_rx_validchk_i    (cxs_rx_validchk_i),
      .cxs_rx_data_i        (cxs_rx_data_i),
      .cxs_rx_datachk_i     (cxs_rx_datachk_i),
      .cxs_rx_cntl_i        (cxs_rx_cntl_i),
      .cxs_rx_cntlchk_i     (cxs_rx_cntlchk_i),
      .cxs_rx_crdgnt_o      (cxs_rx_crdgnt_o),
      .cxs_rx_crdgntchk_o   (cxs_rx_crdgntchk_o),
      .cxs_rx_crdrtn_i      (cxs_rx_crdrtn_i),
      .cxs_rx_crdrtnchk_i   (cxs_rx_crdrtnchk_i),
      .cxs_rx_activereq_i   (cxs_rx_activereq_i),
      .cxs_rx_activereqchk_i(cxs_rx_activereqchk_i),
      .cxs_rx_activeack_o   (cxs_rx_activeack_o),
      .cxs_rx_activeackchk_o(cxs_rx_activeackchk_o),
      .cxs_rx_deacthint_o   (cxs_rx_deacthint_o),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .pready_o             (pready_o),
      .prdata_o             (prdata_o),
      .pslverr_o            (pslverr_o)
  );

  // ===========================================================================
  // Probes of the throughput report
  // ===========================================================================

  // A set-full answer names the victim, not the line that was refused, so
  // every intake acquire is queued per bank and paired with its answer by
  // order and id. A pairing that fails sets probe_lost_o for good.
  typedef struct packed {
    logic [TAG_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] addr;
  } intake_sent_t;

  logic [HF_BANKS-1:0] intake_lost;

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_intake_probe
    intake_sent_t           sent      [$];
    logic                   full_q;
    logic                   set_busy_q;
    logic [LINE_ADDR_W-1:0] line_q;
    logic                   lost_q;

    assign probe_full_o[b]      = full_q;
    assign probe_set_busy_o[b]  = set_busy_q;
    assign probe_full_line_o[b] = line_q;
    assign intake_lost[b]       = lost_q;

    always @(posedge clk_i) begin
      tsy_hf_rsp_t  answer;
      intake_sent_t asked;
      full_q     <= 1'b0;
      set_busy_q <= 1'b0;
      if (rst_ni !== 1'b1) begin
        sent.delete();
        lost_q <= 1'b0;
      end else begin
        answer = u_scb.u_hfilter.hf_ik_rsp_o[b];
        if (u_scb.u_hfilter.hf_ik_rsp_valid_o[b] === 1'b1 && u_scb.u_hfilter.hf_ik_rsp_ready_i[b] === 1'b1) begin
          if (sent.size() == 0 || sent[0].id != answer.id) begin
            lost_q <= 1'b1;
          end else begin
            asked = sent.pop_front();
            full_q     <= answer.status == TRS_SET_FULL;
            set_busy_q <= answer.status == TRS_SET_BUSY;
            line_q     <= asked.addr;
          end
        end
        if (u_scb.u_hfilter.hf_ik_req_valid_i[b] === 1'b1 && u_scb.u_hfilter.hf_ik_req_ready_o[b] === 1'b1) begin
          sent.push_back('{id: u_scb.u_hfilter.hf_ik_req_i[b].id,
                         addr: u_scb.u_hfilter.hf_ik_req_i[b].addr});
        end
      end
    end
  end

  assign probe_lost_o = |intake_lost;

  // Tracker retries as CNT_RETRIES counts them, re-sends of the persistent
  // table, and set-full answers on the requester ports of the home filter
  always @(posedge clk_i) begin
    probe_retry_o        <= rst_ni === 1'b1 && u_scb.u_tracker.retry_o === 1'b1;
    probe_table_resend_o <= rst_ni === 1'b1 && u_scb.u_ptable.resend_fire === 1'b1;
    for (int p = 0; p < HF_NUM_REQ; p++) begin
      probe_port_full_o[p] <= rst_ni === 1'b1 && u_scb.u_hfilter.rsp_valid_o[p] === 1'b1 &&
                              u_scb.u_hfilter.rsp_ready_i[p] === 1'b1 && u_scb.u_hfilter.rsp_o[p].status == TRS_SET_FULL;
    end
  end

  // ===========================================================================
  // Backdoor faults in the stored words
  // ===========================================================================

  // The backdoor sits inside the wrapper, because the simulator builds the
  // wrapper apart from the testbench and a reference from outside cannot
  // reach into it. A request is a level that flips one word, once, until it
  // is lowered again.
  logic tc_flip_taken;
  logic hf_flip_taken;
  logic tc_flip_due;
  logic hf_flip_due;

  assign tc_flip_due = tc_flip_i === 1'b1 && tc_flip_taken === 1'b0;
  assign hf_flip_due = hf_flip_i === 1'b1 && hf_flip_taken === 1'b0;

  always @(posedge clk_i) begin
    tc_flip_taken <= tc_flip_i === 1'b1;
    hf_flip_taken <= hf_flip_i === 1'b1;
  end

  // Tag arrays: way 0 of one set, written at a rising edge while no access
  // of that set is in flight, so the next read of the set finds the error
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_tc_flip
    always @(posedge clk_i) begin
      if (tc_flip_due && tag_flip_bank_i == b) begin
        u_scb.u_tcache.u_array.g_bank[b].u_bank.g_way[0].u_ram.memory_q[tag_flip_set_i] ^= flip_mask_i;
      end
    end
  end

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_hf_flip
    always @(posedge clk_i) begin
      if (hf_flip_due && tag_flip_bank_i == b) begin
        u_scb.u_hfilter.u_array.g_bank[b].u_bank.g_way[0].u_ram.memory_q[tag_flip_set_i] ^= flip_mask_i;
      end
    end
  end

  // Receive buffers: the next header or line stored on one port. The word
  // is caught at the edge that writes it and flipped at the falling edge
  // after, so it never races the write or a read.
  localparam int unsigned RX_STORES = RXB_HDR_BANKS + 1;

  logic [NUM_PORTS-1:0][RX_STORES-1:0]       rx_write;
  logic [NUM_PORTS-1:0][RX_STORES-1:0][31:0] rx_write_slot;
  logic                                      rx_flip_taken;
  logic [31:0]                               rx_catch_count;
  logic [31:0]                               rx_catch_port;
  logic [31:0]                               rx_catch_store;
  logic [31:0]                               rx_catch_slot;
  logic                                      rx_due;

  assign rx_due = rx_catch_count != rx_flip_count_o;

  for (genvar d = 0; d < NUM_PORTS; d++) begin : g_rx_flip
    for (genvar b = 0; b < RXB_HDR_BANKS; b++) begin : g_hdr
      assign rx_write[d][b]      = u_scb.u_link_agent.g_port[d].u_rx_buffer.g_bank[b].u_store.u_ram.write_en_i;
      assign rx_write_slot[d][b] = 32'(u_scb.u_link_agent.g_port[d].u_rx_buffer.g_bank[b].u_store.u_ram.write_addr_i);

      always @(negedge clk_i) begin
        if (rx_due && rx_catch_port == d && rx_catch_store == b) begin
          u_scb.u_link_agent.g_port[d].u_rx_buffer.g_bank[b].u_store.u_ram.memory_q[rx_catch_slot] ^= flip_mask_i;
        end
      end
    end

    assign rx_write[d][RXB_HDR_BANKS]      = u_scb.u_link_agent.g_port[d].u_rx_buffer.u_line_store.u_ram.write_en_i;
    assign rx_write_slot[d][RXB_HDR_BANKS] =
        32'(u_scb.u_link_agent.g_port[d].u_rx_buffer.u_line_store.u_ram.write_addr_i);

    always @(negedge clk_i) begin
      if (rx_due && rx_catch_port == d && rx_catch_store == RXB_HDR_BANKS) begin
        u_scb.u_link_agent.g_port[d].u_rx_buffer.u_line_store.u_ram.memory_q[rx_catch_slot] ^= flip_mask_i;
      end
    end
  end

  // Catch the first header bank written at the edge, or the line store
  always @(posedge clk_i) begin
    bit found;
    found = 1'b0;
    if (rst_ni !== 1'b1) begin
      rx_flip_taken  <= 1'b0;
      rx_catch_count <= '0;
    end else if (rx_flip_i !== 1'b1) begin
      rx_flip_taken <= 1'b0;
    end else if (rx_flip_taken === 1'b0 && rx_flip_port_i < NUM_PORTS) begin
      for (int unsigned store = 0; store < RX_STORES; store++) begin
        if (!found && rx_write[rx_flip_port_i][store] === 1'b1 &&
            (store == RXB_HDR_BANKS) == rx_flip_line_i) begin
          found = 1'b1;
          rx_catch_port  <= rx_flip_port_i;
          rx_catch_store <= store;
          rx_catch_slot  <= rx_write_slot[rx_flip_port_i][store];
        end
      end
      if (found) begin
        rx_flip_taken  <= 1'b1;
        rx_catch_count <= rx_catch_count + 1;
      end
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      rx_flip_count_o <= '0;
    end else begin
      rx_flip_count_o <= rx_catch_count;
    end
  end

endmodule
