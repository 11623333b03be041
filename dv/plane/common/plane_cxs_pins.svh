// =============================================================================
// plane_cxs_pins.svh : CXS pins of every bridge port
// =============================================================================

  wire [NUM_PORTS-1:0]                    tx_valid        [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_validchk     [NUM_INST];
  wire [NUM_PORTS-1:0][FLIT_W-1:0]        tx_data         [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] tx_datachk      [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_CNTL_W-1:0]    tx_cntl         [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] tx_cntlchk      [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_crdgnt       [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_crdgntchk    [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_crdrtn       [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_crdrtnchk    [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_activereq    [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_activereqchk [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_activeack    [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_activeackchk [NUM_INST];
  wire [NUM_PORTS-1:0]                    tx_deacthint    [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_valid        [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_validchk     [NUM_INST];
  wire [NUM_PORTS-1:0][FLIT_W-1:0]        rx_data         [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] rx_datachk      [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_CNTL_W-1:0]    rx_cntl         [NUM_INST];
  wire [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] rx_cntlchk      [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_crdgnt       [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_crdgntchk    [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_crdrtn       [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_crdrtnchk    [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_activereq    [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_activereqchk [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_activeack    [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_activeackchk [NUM_INST];
  wire [NUM_PORTS-1:0]                    rx_deacthint    [NUM_INST];
