/* =============================================================================
 * tsy_scb_regs.h : register offsets, fields and reset values
 * ============================================================================= */

#ifndef TSY_SCB_REGS_H
#define TSY_SCB_REGS_H

/* =============================================================================
 * Map
 * ============================================================================= */

#define TSY_SCB_WINDOW_BYTES              0x1000u
#define TSY_SCB_NUM_PORTS                 3u
#define TSY_SCB_PORT_STRIDE               0x10u
#define TSY_SCB_NUM_ERR_RECORDS           2u
#define TSY_SCB_ERR_STRIDE                0x20u

#define TSY_SCB_ID_OFFSET                 0x000u
#define TSY_SCB_CONFIG_OFFSET             0x004u
#define TSY_SCB_MESH_NODE_OFFSET          0x008u
#define TSY_SCB_DOMAIN_CTL_OFFSET         0x010u
#define TSY_SCB_DOMAIN_STATUS_OFFSET      0x014u
#define TSY_SCB_REQ_TIMEOUT_OFFSET        0x018u
#define TSY_SCB_TC_WAY_LIMIT_OFFSET       0x01Cu
#define TSY_SCB_LINK_CFG_OFFSET           0x020u
#define TSY_SCB_DEACT_TIMEOUT_OFFSET      0x024u
#define TSY_SCB_LINK_CTL_OFFSET(d)        (0x100u + TSY_SCB_PORT_STRIDE * (d))
#define TSY_SCB_LINK_STATUS_OFFSET(d)     (0x104u + TSY_SCB_PORT_STRIDE * (d))
#define TSY_SCB_ERR_STATUS_OFFSET(n)      (0x200u + TSY_SCB_ERR_STRIDE * (n))
#define TSY_SCB_ERR_INFO_OFFSET(n)        (0x204u + TSY_SCB_ERR_STRIDE * (n))
#define TSY_SCB_ERR_ADDR_LO_OFFSET(n)     (0x208u + TSY_SCB_ERR_STRIDE * (n))
#define TSY_SCB_ERR_ADDR_HI_OFFSET(n)     (0x20Cu + TSY_SCB_ERR_STRIDE * (n))
#define TSY_SCB_ERR_COUNT_OFFSET(n)       (0x210u + TSY_SCB_ERR_STRIDE * (n))
#define TSY_SCB_ERR0_STATUS_OFFSET        TSY_SCB_ERR_STATUS_OFFSET(0)
#define TSY_SCB_ERR0_INFO_OFFSET          TSY_SCB_ERR_INFO_OFFSET(0)
#define TSY_SCB_ERR0_ADDR_LO_OFFSET       TSY_SCB_ERR_ADDR_LO_OFFSET(0)
#define TSY_SCB_ERR0_ADDR_HI_OFFSET       TSY_SCB_ERR_ADDR_HI_OFFSET(0)
#define TSY_SCB_ERR0_COUNT_OFFSET         TSY_SCB_ERR_COUNT_OFFSET(0)
#define TSY_SCB_ERR1_STATUS_OFFSET        TSY_SCB_ERR_STATUS_OFFSET(1)
#define TSY_SCB_ERR1_INFO_OFFSET          TSY_SCB_ERR_INFO_OFFSET(1)
#define TSY_SCB_ERR1_ADDR_LO_OFFSET       TSY_SCB_ERR_ADDR_LO_OFFSET(1)
#define TSY_SCB_ERR1_ADDR_HI_OFFSET       TSY_SCB_ERR_ADDR_HI_OFFSET(1)
#define TSY_SCB_ERR1_COUNT_OFFSET         TSY_SCB_ERR_COUNT_OFFSET(1)
#define TSY_SCB_IRQ_ENABLE_OFFSET         0x240u
#define TSY_SCB_IRQ_STATUS_OFFSET         0x244u
#define TSY_SCB_CNT_FLITS_OFFSET(d)       (0x300u + TSY_SCB_PORT_STRIDE * (d))
#define TSY_SCB_CNT_BYTES_OFFSET(d)       (0x304u + TSY_SCB_PORT_STRIDE * (d))
#define TSY_SCB_CNT_STALLS_OFFSET(d)      (0x308u + TSY_SCB_PORT_STRIDE * (d))
#define TSY_SCB_CNT_RETRIES_OFFSET        0x340u
#define TSY_SCB_CNT_ESCALATIONS_OFFSET    0x344u
#define TSY_SCB_CNT_RECALLS_OFFSET        0x348u
#define TSY_SCB_CNT_CTL_OFFSET            0x34Cu

/* =============================================================================
 * Register reset values
 * ============================================================================= */

/* CONFIG also holds the socket and plane straps, which are zero here */
#define TSY_SCB_ID_RESET                  0x53430100u
#define TSY_SCB_CONFIG_RESET              0x0F0F0000u
#define TSY_SCB_MESH_NODE_RESET           0x00312010u
#define TSY_SCB_DOMAIN_CTL_RESET          0x00000000u
#define TSY_SCB_DOMAIN_STATUS_RESET       0x00000000u
#define TSY_SCB_REQ_TIMEOUT_RESET         0x000003E8u
#define TSY_SCB_TC_WAY_LIMIT_RESET        0x00000008u
#define TSY_SCB_LINK_CFG_RESET            0x00001020u
#define TSY_SCB_DEACT_TIMEOUT_RESET       0x00001000u
#define TSY_SCB_LINK_CTL_RESET            0x00000000u
#define TSY_SCB_LINK_STATUS_RESET         0x00000202u
#define TSY_SCB_ERR_STATUS_RESET          0x00000000u
#define TSY_SCB_ERR_INFO_RESET            0x00000000u
#define TSY_SCB_ERR_ADDR_LO_RESET         0x00000000u
#define TSY_SCB_ERR_ADDR_HI_RESET         0x00000000u
#define TSY_SCB_ERR_COUNT_RESET           0x00000000u
#define TSY_SCB_IRQ_ENABLE_RESET          0x00000000u
#define TSY_SCB_IRQ_STATUS_RESET          0x00000000u
#define TSY_SCB_CNT_RESET                 0x00000000u
#define TSY_SCB_CNT_CTL_RESET             0x00000000u

/* =============================================================================
 * Fields: shift, mask in place, reset value of the field
 * ============================================================================= */

/* ID */
#define TSY_SCB_ID_MINOR_SHIFT                    0u
#define TSY_SCB_ID_MINOR_MASK                     0x000000FFu
#define TSY_SCB_ID_MINOR_RESET                    0x00u
#define TSY_SCB_ID_MAJOR_SHIFT                    8u
#define TSY_SCB_ID_MAJOR_MASK                     0x0000FF00u
#define TSY_SCB_ID_MAJOR_RESET                    0x01u
#define TSY_SCB_ID_PART_SHIFT                     16u
#define TSY_SCB_ID_PART_MASK                      0xFFFF0000u
#define TSY_SCB_ID_PART_RESET                     0x5343u

/* CONFIG */
#define TSY_SCB_CONFIG_SOCKET_SHIFT               0u
#define TSY_SCB_CONFIG_SOCKET_MASK                0x00000007u
#define TSY_SCB_CONFIG_PLANE_SHIFT                4u
#define TSY_SCB_CONFIG_PLANE_MASK                 0x00000030u
#define TSY_SCB_CONFIG_TC_LINES_LOG2_SHIFT        16u
#define TSY_SCB_CONFIG_TC_LINES_LOG2_MASK         0x001F0000u
#define TSY_SCB_CONFIG_TC_LINES_LOG2_RESET        15u
#define TSY_SCB_CONFIG_HF_LINES_LOG2_SHIFT        24u
#define TSY_SCB_CONFIG_HF_LINES_LOG2_MASK         0x1F000000u
#define TSY_SCB_CONFIG_HF_LINES_LOG2_RESET        15u

/* MESH_NODE */
#define TSY_SCB_MESH_NODE_HOME_NODE_SHIFT         0u
#define TSY_SCB_MESH_NODE_HOME_NODE_MASK          0x0000007Fu
#define TSY_SCB_MESH_NODE_HOME_NODE_RESET         0x10u
#define TSY_SCB_MESH_NODE_BRIDGE_NODE_SHIFT       8u
#define TSY_SCB_MESH_NODE_BRIDGE_NODE_MASK        0x00007F00u
#define TSY_SCB_MESH_NODE_BRIDGE_NODE_RESET       0x20u
#define TSY_SCB_MESH_NODE_HOME_LSB_SHIFT          16u
#define TSY_SCB_MESH_NODE_HOME_LSB_MASK           0x003F0000u
#define TSY_SCB_MESH_NODE_HOME_LSB_RESET          49u

/* DOMAIN_CTL */
#define TSY_SCB_DOMAIN_CTL_JOIN_REQ_SHIFT         0u
#define TSY_SCB_DOMAIN_CTL_JOIN_REQ_MASK          0x00000001u
#define TSY_SCB_DOMAIN_CTL_JOIN_REQ_RESET         0u
#define TSY_SCB_DOMAIN_CTL_QUIESCE_REQ_SHIFT      1u
#define TSY_SCB_DOMAIN_CTL_QUIESCE_REQ_MASK       0x00000002u
#define TSY_SCB_DOMAIN_CTL_QUIESCE_REQ_RESET      0u

/* DOMAIN_STATUS */
#define TSY_SCB_DOMAIN_STATUS_JOIN_ACK_SHIFT      0u
#define TSY_SCB_DOMAIN_STATUS_JOIN_ACK_MASK       0x00000001u
#define TSY_SCB_DOMAIN_STATUS_JOIN_ACK_RESET      0u
#define TSY_SCB_DOMAIN_STATUS_IDLE_SHIFT          1u
#define TSY_SCB_DOMAIN_STATUS_IDLE_MASK           0x00000002u
#define TSY_SCB_DOMAIN_STATUS_IDLE_RESET          0u

/* REQ_TIMEOUT */
#define TSY_SCB_REQ_TIMEOUT_CYCLES_SHIFT          0u
#define TSY_SCB_REQ_TIMEOUT_CYCLES_MASK           0x0000FFFFu
#define TSY_SCB_REQ_TIMEOUT_CYCLES_RESET          1000u

/* TC_WAY_LIMIT: writes outside 1 to 16 are clamped to that range */
#define TSY_SCB_TC_WAY_LIMIT_WAYS_SHIFT           0u
#define TSY_SCB_TC_WAY_LIMIT_WAYS_MASK            0x0000001Fu
#define TSY_SCB_TC_WAY_LIMIT_WAYS_RESET           8u
#define TSY_SCB_TC_WAY_LIMIT_WAYS_MIN             1u
#define TSY_SCB_TC_WAY_LIMIT_WAYS_MAX             16u

/* LINK_CFG */
#define TSY_SCB_LINK_CFG_CRD_IDLE_SHIFT           0u
#define TSY_SCB_LINK_CFG_CRD_IDLE_MASK            0x000000FFu
#define TSY_SCB_LINK_CFG_CRD_IDLE_RESET           32u
#define TSY_SCB_LINK_CFG_REQ_STARVE_SHIFT         8u
#define TSY_SCB_LINK_CFG_REQ_STARVE_MASK          0x0000FF00u
#define TSY_SCB_LINK_CFG_REQ_STARVE_RESET         16u

/* DEACT_TIMEOUT */
#define TSY_SCB_DEACT_TIMEOUT_CYCLES_SHIFT        0u
#define TSY_SCB_DEACT_TIMEOUT_CYCLES_MASK         0x0000FFFFu
#define TSY_SCB_DEACT_TIMEOUT_CYCLES_RESET        4096u

/* LINK_CTL[d] */
#define TSY_SCB_LINK_CTL_LINK_EN_SHIFT            0u
#define TSY_SCB_LINK_CTL_LINK_EN_MASK             0x00000001u
#define TSY_SCB_LINK_CTL_LINK_EN_RESET            0u
#define TSY_SCB_LINK_CTL_LINK_REQ_SHIFT           1u
#define TSY_SCB_LINK_CTL_LINK_REQ_MASK            0x00000002u
#define TSY_SCB_LINK_CTL_LINK_REQ_RESET           0u
#define TSY_SCB_LINK_CTL_LINK_UP_SHIFT            2u
#define TSY_SCB_LINK_CTL_LINK_UP_MASK             0x00000004u
#define TSY_SCB_LINK_CTL_LINK_UP_RESET            0u
#define TSY_SCB_LINK_CTL_DEACT_HINT_SHIFT         3u
#define TSY_SCB_LINK_CTL_DEACT_HINT_MASK          0x00000008u
#define TSY_SCB_LINK_CTL_DEACT_HINT_RESET         0u

/* LINK_STATUS[d] */
#define TSY_SCB_LINK_STATUS_LINK_ACK_SHIFT        0u
#define TSY_SCB_LINK_STATUS_LINK_ACK_MASK         0x00000001u
#define TSY_SCB_LINK_STATUS_LINK_ACK_RESET        0u
#define TSY_SCB_LINK_STATUS_LINK_DOWN_SHIFT       1u
#define TSY_SCB_LINK_STATUS_LINK_DOWN_MASK        0x00000002u
#define TSY_SCB_LINK_STATUS_LINK_DOWN_RESET       1u
#define TSY_SCB_LINK_STATUS_TX_STATE_SHIFT        4u
#define TSY_SCB_LINK_STATUS_TX_STATE_MASK         0x00000030u
#define TSY_SCB_LINK_STATUS_TX_STATE_RESET        0u
#define TSY_SCB_LINK_STATUS_RX_STATE_SHIFT        6u
#define TSY_SCB_LINK_STATUS_RX_STATE_MASK         0x000000C0u
#define TSY_SCB_LINK_STATUS_RX_STATE_RESET        0u
#define TSY_SCB_LINK_STATUS_PEER_DEACT_HINT_SHIFT 8u
#define TSY_SCB_LINK_STATUS_PEER_DEACT_HINT_MASK  0x00000100u
#define TSY_SCB_LINK_STATUS_PEER_DEACT_HINT_RESET 0u
#define TSY_SCB_LINK_STATUS_RX_EMPTY_SHIFT        9u
#define TSY_SCB_LINK_STATUS_RX_EMPTY_MASK         0x00000200u
#define TSY_SCB_LINK_STATUS_RX_EMPTY_RESET        1u

/* TX_STATE and RX_STATE values */
#define TSY_SCB_CXS_STOP                          0u
#define TSY_SCB_CXS_ACTIVATE                      1u
#define TSY_SCB_CXS_RUN                           2u
#define TSY_SCB_CXS_DEACTIVATE                    3u

/* ERRn_STATUS: VALID and OVERFLOW are write-one-to-clear */
#define TSY_SCB_ERR_STATUS_VALID_SHIFT            0u
#define TSY_SCB_ERR_STATUS_VALID_MASK             0x00000001u
#define TSY_SCB_ERR_STATUS_VALID_RESET            0u
#define TSY_SCB_ERR_STATUS_OVERFLOW_SHIFT         1u
#define TSY_SCB_ERR_STATUS_OVERFLOW_MASK          0x00000002u
#define TSY_SCB_ERR_STATUS_OVERFLOW_RESET         0u
#define TSY_SCB_ERR_STATUS_FATAL_SHIFT            2u
#define TSY_SCB_ERR_STATUS_FATAL_MASK             0x00000004u
#define TSY_SCB_ERR_STATUS_FATAL_RESET            0u
#define TSY_SCB_ERR_STATUS_CODE_SHIFT             8u
#define TSY_SCB_ERR_STATUS_CODE_MASK              0x00001F00u
#define TSY_SCB_ERR_STATUS_CODE_RESET             0u

/* ERRn_INFO */
#define TSY_SCB_ERR_INFO_PORT_SHIFT               0u
#define TSY_SCB_ERR_INFO_PORT_MASK                0x00000003u
#define TSY_SCB_ERR_INFO_PORT_RESET               0u
#define TSY_SCB_ERR_INFO_WAY_SHIFT                4u
#define TSY_SCB_ERR_INFO_WAY_MASK                 0x000000F0u
#define TSY_SCB_ERR_INFO_WAY_RESET                0u
#define TSY_SCB_ERR_INFO_SET_SHIFT                8u
#define TSY_SCB_ERR_INFO_SET_MASK                 0x0007FF00u
#define TSY_SCB_ERR_INFO_SET_RESET                0u
#define TSY_SCB_ERR_INFO_BANK_SHIFT               20u
#define TSY_SCB_ERR_INFO_BANK_MASK                0x00F00000u
#define TSY_SCB_ERR_INFO_BANK_RESET               0u

/* ERRn_ADDR_LO and ERRn_ADDR_HI: line address bits [31:0] and [45:32] */
#define TSY_SCB_ERR_ADDR_LO_ADDR_SHIFT            0u
#define TSY_SCB_ERR_ADDR_LO_ADDR_MASK             0xFFFFFFFFu
#define TSY_SCB_ERR_ADDR_LO_ADDR_RESET            0u
#define TSY_SCB_ERR_ADDR_HI_ADDR_SHIFT            0u
#define TSY_SCB_ERR_ADDR_HI_ADDR_MASK             0x00003FFFu
#define TSY_SCB_ERR_ADDR_HI_ADDR_RESET            0u

/* ERRn_COUNT: saturates */
#define TSY_SCB_ERR_COUNT_COUNT_SHIFT             0u
#define TSY_SCB_ERR_COUNT_COUNT_MASK              0x0000FFFFu
#define TSY_SCB_ERR_COUNT_COUNT_RESET             0u

/* IRQ_ENABLE and IRQ_STATUS */
#define TSY_SCB_IRQ_ENABLE_ERR0_SHIFT             0u
#define TSY_SCB_IRQ_ENABLE_ERR0_MASK              0x00000001u
#define TSY_SCB_IRQ_ENABLE_ERR0_RESET             0u
#define TSY_SCB_IRQ_ENABLE_ERR1_SHIFT             1u
#define TSY_SCB_IRQ_ENABLE_ERR1_MASK              0x00000002u
#define TSY_SCB_IRQ_ENABLE_ERR1_RESET             0u
#define TSY_SCB_IRQ_STATUS_ERR0_SHIFT             0u
#define TSY_SCB_IRQ_STATUS_ERR0_MASK              0x00000001u
#define TSY_SCB_IRQ_STATUS_ERR0_RESET             0u
#define TSY_SCB_IRQ_STATUS_ERR1_SHIFT             1u
#define TSY_SCB_IRQ_STATUS_ERR1_MASK              0x00000002u
#define TSY_SCB_IRQ_STATUS_ERR1_RESET             0u

/* Counters: 32 bits, wrapping */
#define TSY_SCB_CNT_VALUE_SHIFT                   0u
#define TSY_SCB_CNT_VALUE_MASK                    0xFFFFFFFFu
#define TSY_SCB_CNT_CTL_ENABLE_SHIFT              0u
#define TSY_SCB_CNT_CTL_ENABLE_MASK               0x00000001u
#define TSY_SCB_CNT_CTL_ENABLE_RESET              0u

/* =============================================================================
 * Error codes of ERRn_STATUS.CODE
 * ============================================================================= */

#define TSY_SCB_ERR_CODE_CNTL_PARITY              0x01u
#define TSY_SCB_ERR_CODE_CTRL_PARITY              0x02u
#define TSY_SCB_ERR_CODE_HDR_PARITY               0x03u
#define TSY_SCB_ERR_CODE_DATA_PARITY              0x04u
#define TSY_SCB_ERR_CODE_END_ERROR                0x05u
#define TSY_SCB_ERR_CODE_OUT_OF_SEQUENCE          0x06u
#define TSY_SCB_ERR_CODE_DEACT_TIMEOUT            0x07u
#define TSY_SCB_ERR_CODE_STORE_CORRECTED          0x08u
#define TSY_SCB_ERR_CODE_STORE_HDR_UNCORRECTED    0x09u
#define TSY_SCB_ERR_CODE_STORE_LINE_UNCORRECTED   0x0Au
#define TSY_SCB_ERR_CODE_ARRAY_CORRECTED          0x0Bu
#define TSY_SCB_ERR_CODE_TC_UNCORRECTED           0x0Cu
#define TSY_SCB_ERR_CODE_HF_UNCORRECTED           0x0Du
#define TSY_SCB_ERR_CODE_BAD_TOKENS               0x10u
#define TSY_SCB_ERR_CODE_BAD_REQUEST              0x11u
#define TSY_SCB_ERR_CODE_NOT_JOINED               0x12u

#endif
