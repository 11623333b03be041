// =============================================================================
// plane_link.svh : link model of one port direction
// =============================================================================

// Placed inside the generate loops over senders and ports (genvar d), with
// FROM and TO naming the sending and receiving entries of the pin arrays and
// K the link number.

      link_model #(
        .MAX_LATENCY (MAX_LATENCY)
      ) u_link (
        .clk_i             (clk),
        .link_i            (K),
        .clear_i           (link_clear),
        .fwd_latency_i     (fwd_latency[K]),
        .rev_latency_i     (rev_latency[K]),
        .fault_i           (fault_req[K]),
        .fault_count_o     (fault_count[K]),
        .tx_valid_i        (tx_valid[FROM][d]),
        .tx_validchk_i     (tx_validchk[FROM][d]),
        .tx_data_i         (tx_data[FROM][d]),
        .tx_datachk_i      (tx_datachk[FROM][d]),
        .tx_cntl_i         (tx_cntl[FROM][d]),
        .tx_cntlchk_i      (tx_cntlchk[FROM][d]),
        .tx_crdrtn_i       (tx_crdrtn[FROM][d]),
        .tx_crdrtnchk_i    (tx_crdrtnchk[FROM][d]),
        .tx_activereq_i    (tx_activereq[FROM][d]),
        .tx_activereqchk_i (tx_activereqchk[FROM][d]),
        .tx_crdgnt_o       (tx_crdgnt[FROM][d]),
        .tx_crdgntchk_o    (tx_crdgntchk[FROM][d]),
        .tx_activeack_o    (tx_activeack[FROM][d]),
        .tx_activeackchk_o (tx_activeackchk[FROM][d]),
        .tx_deacthint_o    (tx_deacthint[FROM][d]),
        .rx_valid_o        (rx_valid[TO][d]),
        .rx_validchk_o     (rx_validchk[TO][d]),
        .rx_data_o         (rx_data[TO][d]),
        .rx_datachk_o      (rx_datachk[TO][d]),
        .rx_cntl_o         (rx_cntl[TO][d]),
        .rx_cntlchk_o      (rx_cntlchk[TO][d]),
        .rx_crdrtn_o       (rx_crdrtn[TO][d]),
        .rx_crdrtnchk_o    (rx_crdrtnchk[TO][d]),
        .rx_activereq_o    (rx_activereq[TO][d]),
        .rx_activereqchk_o (rx_activereqchk[TO][d]),
        .rx_crdgnt_i       (rx_crdgnt[TO][d]),
        .rx_crdgntchk_i    (rx_crdgntchk[TO][d]),
        .rx_activeack_i    (rx_activeack[TO][d]),
        .rx_activeackchk_i (rx_activeackchk[TO][d]),
        .rx_deacthint_i    (rx_deacthint[TO][d])
      );
