#ifndef CKB_IOB_REGS_H
#define CKB_IOB_REGS_H

/* Byte offsets on APB, every register 32 bits wide */
#define CKB_REG_ID               0x000u
#define CKB_REG_STATE            0x004u
#define CKB_REG_CMD              0x008u
#define CKB_REG_RETRY_MAX        0x00Cu
#define CKB_REG_FLUSH_LIMIT      0x010u
#define CKB_REG_TIMEOUT          0x014u
#define CKB_REG_TICK_DIV         0x018u
#define CKB_REG_FAULT_STATUS     0x020u
#define CKB_REG_FAULT_PROMOTE    0x024u
#define CKB_REG_FAULT_IRQ_EN     0x028u
#define CKB_REG_FAULT_FIRST      0x02Cu
#define CKB_REG_INJ_CTRL         0x030u
#define CKB_REG_DOM_FAILED_LO    0x040u
#define CKB_REG_DOM_FAILED_HI    0x044u

/* Per-port blocks */
#define CKB_REG_SHADOW_BASE      0x100u
#define CKB_REG_ACTIVE_BASE      0x200u
#define CKB_REG_PORT_STRIDE      0x040u
#define CKB_REG_PORT_DMODE       0x000u
#define CKB_REG_PORT_QOS         0x004u
#define CKB_REG_PORT_WIN_BASE    0x010u
#define CKB_REG_PORT_WIN_TARGET  0x014u
#define CKB_REG_PORT_WIN_CFG     0x018u
#define CKB_REG_WIN_STRIDE       0x00Cu

#define CKB_REG_SHADOW(port, reg) \
  (CKB_REG_SHADOW_BASE + (port) * CKB_REG_PORT_STRIDE + (reg))
#define CKB_REG_ACTIVE(port, reg) \
  (CKB_REG_ACTIVE_BASE + (port) * CKB_REG_PORT_STRIDE + (reg))
#define CKB_REG_WIN(win, reg)    ((reg) + (win) * CKB_REG_WIN_STRIDE)

#define CKB_NUM_WIN              4u
#define CKB_NUM_DOM              64u

/* ID */
#define CKB_ID_VERSION_SHIFT     0u
#define CKB_ID_VERSION_MASK      0x000000FFu
#define CKB_ID_PORTS_SHIFT       8u
#define CKB_ID_PORTS_MASK        0x0000FF00u
#define CKB_ID_MAGIC_SHIFT       16u
#define CKB_ID_MAGIC_MASK        0xFFFF0000u
#define CKB_ID_MAGIC             0xCB10u
#define CKB_ID_VERSION           0x10u  /* release 1.0: major in [7:4], minor in [3:0] */
#define CKB_ID_RESET_X1          0xCB100110u
#define CKB_ID_RESET_X4          0xCB100410u
#define CKB_IOB_RELEASE_MAJOR    1u
#define CKB_IOB_RELEASE_MINOR    0u

/* STATE */
#define CKB_STATE_STATE_SHIFT    0u
#define CKB_STATE_STATE_MASK     0x00000003u
#define CKB_STATE_LINK_UP        0x00000004u
#define CKB_STATE_FORCED_END     0x00000008u
#define CKB_STATE_APPLY_SHIFT    4u
#define CKB_STATE_APPLY_MASK     0x00000070u
#define CKB_STATE_INJ_ARMED      0x00000080u
#define CKB_STATE_RESET          0x00000000u

#define CKB_STATE_RUN            0u
#define CKB_STATE_FLUSH          1u
#define CKB_STATE_SAFE           2u

#define CKB_APPLY_IDLE           0u
#define CKB_APPLY_BUSY           1u
#define CKB_APPLY_DONE           2u
#define CKB_APPLY_REJECTED       3u
#define CKB_APPLY_ABORTED        4u

/* CMD */
#define CKB_CMD_APPLY            0x00000001u
#define CKB_CMD_FLUSH            0x00000002u
#define CKB_CMD_RESUME           0x00000004u

/* Global settings */
#define CKB_RETRY_MAX_MASK       0x0000000Fu
#define CKB_RETRY_MAX_RESET      4u
#define CKB_FLUSH_LIMIT_MASK     0x0000FFFFu
#define CKB_FLUSH_LIMIT_RESET    1024u
#define CKB_TIMEOUT_MASK         0x000000FFu
#define CKB_TIMEOUT_RESET        64u
#define CKB_TICK_DIV_MASK        0x0000FFFFu
#define CKB_TICK_DIV_RESET       256u

/* Fault log */
#define CKB_FAULT_STATUS_RESET   0x00000000u
#define CKB_FAULT_PROMOTE_RESET  0x00000000u
#define CKB_FAULT_IRQ_EN_RESET   0xFFFFFFFFu
#define CKB_FAULT_FIRST_CODE_SHIFT  0u
#define CKB_FAULT_FIRST_CODE_MASK   0x0000001Fu
#define CKB_FAULT_FIRST_INDEX_SHIFT 8u
#define CKB_FAULT_FIRST_INDEX_MASK  0x0000FF00u
#define CKB_FAULT_FIRST_VALID       0x80000000u
#define CKB_FAULT_FIRST_RESET       0x00000000u

/* INJ_CTRL */
#define CKB_INJ_CTRL_POINT_SHIFT 0u
#define CKB_INJ_CTRL_POINT_MASK  0x0000000Fu
#define CKB_INJ_CTRL_BIT_SHIFT   8u
#define CKB_INJ_CTRL_BIT_MASK    0x0001FF00u
#define CKB_INJ_CTRL_ARM         0x80000000u
#define CKB_INJ_CTRL_RESET       0x00000000u

/* DOM_FAILED_LO and DOM_FAILED_HI */
#define CKB_DOM_FAILED_RESET     0x00000000u

/* DMODE */
#define CKB_DMODE_MASK           0x00000003u
#define CKB_DMODE_PER_ID         0u
#define CKB_DMODE_PER_PORT       1u
#define CKB_DMODE_RELAXED        2u
#define CKB_DMODE_RESET          CKB_DMODE_PER_ID

/* QOS */
#define CKB_QOS_WEIGHT_SHIFT       0u
#define CKB_QOS_WEIGHT_MASK        0x0000000Fu
#define CKB_QOS_WR_TRK_CAP_SHIFT   4u
#define CKB_QOS_WR_TRK_CAP_MASK    0x000003F0u
#define CKB_QOS_RD_TRK_CAP_SHIFT   10u
#define CKB_QOS_RD_TRK_CAP_MASK    0x0000FC00u
#define CKB_QOS_WR_SLOT_CAP_SHIFT  16u
#define CKB_QOS_WR_SLOT_CAP_MASK   0x007F0000u
#define CKB_QOS_RD_SLOT_CAP_SHIFT  24u
#define CKB_QOS_RD_SLOT_CAP_MASK   0x7F000000u
#define CKB_QOS_RESET_X1           0x4060C301u  /* weight 1, caps 48, 48, 96, 64 */
#define CKB_QOS_RESET_X4           0x101830C1u  /* weight 1, caps 12, 12, 24, 16 */

/* Windows, in 4 KiB units of address bits 39:12 */
#define CKB_WIN_ADDR_SHIFT         12u
#define CKB_WIN_BASE_MASK          0x0FFFFFFFu
#define CKB_WIN_TARGET_MASK        0x0FFFFFFFu
#define CKB_WIN_CFG_EN             0x00000001u
#define CKB_WIN_CFG_SIZE_SHIFT     8u
#define CKB_WIN_CFG_SIZE_MASK      0x00003F00u
#define CKB_WIN_SIZE_LOG2_MIN      12u
#define CKB_WIN_SIZE_LOG2_MAX      40u
#define CKB_WIN_BASE_RESET         0x00000000u
#define CKB_WIN_TARGET_RESET       0x00000000u
#define CKB_WIN0_CFG_RESET         0x00002801u  /* enabled, 2^40 bytes */
#define CKB_WIN_CFG_RESET          0x00000000u  /* windows 1 to 3 */

/* Fault codes, one FAULT_STATUS bit each */
#define CKB_FC_NONE              0u
#define CKB_FC_AW_ADDR_PAR       1u
#define CKB_FC_AW_CTL_PAR        2u
#define CKB_FC_AR_ADDR_PAR       3u
#define CKB_FC_AR_CTL_PAR        4u
#define CKB_FC_W_PAR             5u
#define CKB_FC_WBUF_PAR          6u
#define CKB_FC_ROB_PAR           7u
#define CKB_FC_DATI_PAR          8u
#define CKB_FC_SNP_HDR_PAR       9u
#define CKB_FC_RSP_HDR_PAR       10u
#define CKB_FC_DATI_HDR_PAR      11u
#define CKB_FC_REQ_EGR_PAR       12u
#define CKB_FC_DATO_HDR_PAR      13u
#define CKB_FC_DATO_DATA_PAR     14u
#define CKB_FC_SRSP_EGR_PAR      15u
#define CKB_FC_B_EGR_PAR         16u
#define CKB_FC_R_HDR_PAR         17u
#define CKB_FC_R_DATA_PAR        18u
#define CKB_FC_TO_GRANT          19u
#define CKB_FC_TO_WACK           20u
#define CKB_FC_TO_RDATA          21u
#define CKB_FC_WDOG              22u
#define CKB_FC_PROTO             23u
#define CKB_FC_LINK_LOST         24u
#define CKB_FC_WIN_MISS          25u
#define CKB_FC_GRANT_ERR         26u
#define CKB_FC_WACK_ERR          27u
#define CKB_FC_WLAST             28u

#define CKB_FAULT_BIT(code)      (1u << (code))

/* Classes that are fatal without a FAULT_PROMOTE bit */
#define CKB_FATAL_DEFAULT                                                    \
  (CKB_FAULT_BIT(CKB_FC_AW_CTL_PAR) | CKB_FAULT_BIT(CKB_FC_AR_CTL_PAR) |     \
   CKB_FAULT_BIT(CKB_FC_SNP_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_RSP_HDR_PAR) |   \
   CKB_FAULT_BIT(CKB_FC_DATI_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_REQ_EGR_PAR) |  \
   CKB_FAULT_BIT(CKB_FC_DATO_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_SRSP_EGR_PAR) | \
   CKB_FAULT_BIT(CKB_FC_B_EGR_PAR) | CKB_FAULT_BIT(CKB_FC_R_HDR_PAR) |       \
   CKB_FAULT_BIT(CKB_FC_TO_GRANT) | CKB_FAULT_BIT(CKB_FC_TO_WACK) |          \
   CKB_FAULT_BIT(CKB_FC_TO_RDATA) | CKB_FAULT_BIT(CKB_FC_WDOG) |             \
   CKB_FAULT_BIT(CKB_FC_PROTO) | CKB_FAULT_BIT(CKB_FC_LINK_LOST) |           \
   CKB_FAULT_BIT(CKB_FC_WLAST))

/* Classes that count as a forced end and block resume until reset */
#define CKB_FORCED_END_CODES                                                 \
  (CKB_FAULT_BIT(CKB_FC_SNP_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_RSP_HDR_PAR) |   \
   CKB_FAULT_BIT(CKB_FC_DATI_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_REQ_EGR_PAR) |  \
   CKB_FAULT_BIT(CKB_FC_DATO_HDR_PAR) | CKB_FAULT_BIT(CKB_FC_SRSP_EGR_PAR) | \
   CKB_FAULT_BIT(CKB_FC_LINK_LOST))

/* Injection points for INJ_CTRL */
#define CKB_INJ_AW               0u
#define CKB_INJ_W                1u
#define CKB_INJ_AR               2u
#define CKB_INJ_SNP              3u
#define CKB_INJ_RSP              4u
#define CKB_INJ_DATI             5u
#define CKB_INJ_REQ              6u
#define CKB_INJ_DATO             7u
#define CKB_INJ_SRSP             8u
#define CKB_INJ_B                9u
#define CKB_INJ_R                10u
#define CKB_INJ_WBUF             11u
#define CKB_INJ_ROB              12u
#define CKB_INJ_TMO              13u
#define CKB_INJ_WDOG             14u

#endif
