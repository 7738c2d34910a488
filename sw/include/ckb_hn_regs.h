#ifndef CKB_HN_REGS_H
#define CKB_HN_REGS_H

/* Byte offsets on APB, every register 32 bits wide */
#define CKB_HN_REG_ID                0x000u
#define CKB_HN_REG_STATUS            0x004u
#define CKB_HN_REG_LINK_STATUS       0x008u
#define CKB_HN_REG_AGENT_OFFLINE     0x00Cu
#define CKB_HN_REG_RANGE_BASE        0x010u
#define CKB_HN_REG_RANGE_LIMIT       0x014u
#define CKB_HN_REG_LOCK_BASE         0x018u
#define CKB_HN_REG_LOCK_LIMIT        0x01Cu
#define CKB_HN_REG_SNP_TIMEOUT       0x020u
#define CKB_HN_REG_MEM_TIMEOUT       0x024u
#define CKB_HN_REG_TICK_DIV          0x028u
#define CKB_HN_REG_FAULT_STATUS      0x030u
#define CKB_HN_REG_FAULT_PROMOTE     0x034u
#define CKB_HN_REG_FAULT_IRQ_EN      0x038u
#define CKB_HN_REG_FAULT_FIRST       0x03Cu
#define CKB_HN_REG_INJ_CTRL          0x040u
#define CKB_HN_REG_STALE_COUNT       0x050u
#define CKB_HN_REG_EVICT_COUNT       0x054u
#define CKB_HN_REG_REFUSE_COUNT      0x058u
#define CKB_HN_REG_LOCK_GRANT_COUNT  0x05Cu
#define CKB_HN_REG_LOCK_ERR_COUNT    0x060u
#define CKB_HN_REG_TRK_CAP_BASE      0x100u
#define CKB_HN_REG_TRK_CAP_STRIDE    0x004u
#define CKB_HN_REG_WR_CAP_BASE       0x140u
#define CKB_HN_REG_WR_CAP_STRIDE     0x004u

#define CKB_HN_REG_TRK_CAP(agent) \
  (CKB_HN_REG_TRK_CAP_BASE + (agent) * CKB_HN_REG_TRK_CAP_STRIDE)
#define CKB_HN_REG_WR_CAP(agent) \
  (CKB_HN_REG_WR_CAP_BASE + (agent) * CKB_HN_REG_WR_CAP_STRIDE)

#define CKB_HN_MAX_AGENTS            16u

/* ID */
#define CKB_HN_ID_VERSION_SHIFT      0u
#define CKB_HN_ID_VERSION_MASK       0x000000FFu
#define CKB_HN_ID_AGENTS_SHIFT       8u
#define CKB_HN_ID_AGENTS_MASK        0x0000FF00u
#define CKB_HN_ID_MAGIC_SHIFT        16u
#define CKB_HN_ID_MAGIC_MASK         0xFFFF0000u
#define CKB_HN_ID_MAGIC              0xCB20u
#define CKB_HN_ID_VERSION            0x01u
#define CKB_HN_ID_RESET(agents) \
  ((CKB_HN_ID_MAGIC << CKB_HN_ID_MAGIC_SHIFT) | ((agents) << CKB_HN_ID_AGENTS_SHIFT) | \
   CKB_HN_ID_VERSION)

/* STATUS */
#define CKB_HN_STATUS_INIT_DONE_BIT  0u
#define CKB_HN_STATUS_MEM_STOP_BIT   1u
#define CKB_HN_STATUS_INIT_DONE      0x00000001u
#define CKB_HN_STATUS_MEM_STOP       0x00000002u

/* LINK_STATUS, one bit per agent in each half */
#define CKB_HN_LINK_UP_SHIFT         0u
#define CKB_HN_LINK_UP_MASK          0x0000FFFFu
#define CKB_HN_LINK_DOWN_SHIFT       16u
#define CKB_HN_LINK_DOWN_MASK        0xFFFF0000u

/* AGENT_OFFLINE */
#define CKB_HN_AGENT_OFFLINE_MASK    0x0000FFFFu
#define CKB_HN_AGENT_OFFLINE_RESET   0x00000000u

/* Served range and lock window, in 4 KiB pages of address bits 39:12 */
#define CKB_HN_PAGE_SHIFT            12u
#define CKB_HN_PAGE_MASK             0x0FFFFFFFu
#define CKB_HN_RANGE_BASE_RESET      0x00000000u
#define CKB_HN_RANGE_LIMIT_RESET     0x0FFFFFFFu
#define CKB_HN_LOCK_BASE_RESET       0x0FFFFFFFu
#define CKB_HN_LOCK_LIMIT_RESET      0x00000000u

/* Timeouts and prescaler */
#define CKB_HN_TIMEOUT_MASK          0x000000FFu
#define CKB_HN_SNP_TIMEOUT_RESET     64u
#define CKB_HN_MEM_TIMEOUT_RESET     64u
#define CKB_HN_TICK_DIV_MASK         0x0000FFFFu
#define CKB_HN_TICK_DIV_RESET        256u

/* TRK_CAP */
#define CKB_HN_TRK_CAP_MASK          0x0000003Fu
#define CKB_HN_TRK_CAP_RESET         32u
#define CKB_HN_TRK_CAP_MAX           32u

/* WR_CAP */
#define CKB_HN_WR_CAP_MASK           0x0000003Fu
#define CKB_HN_WR_CAP_RESET          32u
#define CKB_HN_WR_CAP_MAX            32u

/* Counters, 32 bits, saturating, cleared by any write */
#define CKB_HN_COUNT_MAX             0xFFFFFFFFu
#define CKB_HN_COUNT_RESET           0x00000000u

/* Fault log */
#define CKB_HN_FAULT_STATUS_RESET    0x00000000u
#define CKB_HN_FAULT_PROMOTE_RESET   0x00000000u
#define CKB_HN_FAULT_IRQ_EN_RESET    0xFFFFFFFFu
#define CKB_HN_FAULT_FIRST_CODE_SHIFT   0u
#define CKB_HN_FAULT_FIRST_CODE_MASK    0x0000001Fu
#define CKB_HN_FAULT_FIRST_INDEX_SHIFT  8u
#define CKB_HN_FAULT_FIRST_INDEX_MASK   0x0000FF00u
#define CKB_HN_FAULT_FIRST_LOST_BIT     30u
#define CKB_HN_FAULT_FIRST_VALID_BIT    31u
#define CKB_HN_FAULT_FIRST_LOST         0x40000000u
#define CKB_HN_FAULT_FIRST_VALID        0x80000000u
#define CKB_HN_FAULT_FIRST_RESET        0x00000000u

/* INJ_CTRL */
#define CKB_HN_INJ_CTRL_POINT_SHIFT  0u
#define CKB_HN_INJ_CTRL_POINT_MASK   0x0000000Fu
#define CKB_HN_INJ_CTRL_BIT_SHIFT    8u
#define CKB_HN_INJ_CTRL_BIT_MASK     0x0001FF00u
#define CKB_HN_INJ_CTRL_AGENT_SHIFT  24u
#define CKB_HN_INJ_CTRL_AGENT_MASK   0x0F000000u
#define CKB_HN_INJ_CTRL_ARM_BIT      31u
#define CKB_HN_INJ_CTRL_ARM          0x80000000u
#define CKB_HN_INJ_CTRL_RESET        0x00000000u

/* Fault codes, one FAULT_STATUS bit each */
#define CKB_HN_FC_NONE               0u
#define CKB_HN_FC_REQ_HDR_PAR        1u
#define CKB_HN_FC_SRSP_HDR_PAR       2u
#define CKB_HN_FC_DATI_HDR_PAR       3u
#define CKB_HN_FC_DATI_DATA_PAR      4u
#define CKB_HN_FC_NO_CREDIT          5u
#define CKB_HN_FC_SNP_TAG            6u
#define CKB_HN_FC_SNP_TIMEOUT        7u
#define CKB_HN_FC_MEM_TIMEOUT        8u
#define CKB_HN_FC_MEM_BRESP          9u
#define CKB_HN_FC_MEM_RRESP          10u
#define CKB_HN_FC_MEM_RDATA_PAR      11u
#define CKB_HN_FC_MEM_RCTL_PAR       12u
#define CKB_HN_FC_MEM_BCTL_PAR       13u
#define CKB_HN_FC_SF_PAR             14u
#define CKB_HN_FC_BUF_PAR            15u
#define CKB_HN_FC_EGR_PAR            16u
#define CKB_HN_FC_STALE              17u
#define CKB_HN_FC_LOCK_ERR           18u
#define CKB_HN_FC_RANGE              19u

#define CKB_HN_FAULT_BIT(code)       (1u << (code))

/* Classes that are fatal without a FAULT_PROMOTE bit */
#define CKB_HN_FATAL_DEFAULT                                                      \
  (CKB_HN_FAULT_BIT(CKB_HN_FC_REQ_HDR_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_SRSP_HDR_PAR) |  \
   CKB_HN_FAULT_BIT(CKB_HN_FC_DATI_HDR_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_NO_CREDIT) |    \
   CKB_HN_FAULT_BIT(CKB_HN_FC_SNP_TAG) | CKB_HN_FAULT_BIT(CKB_HN_FC_SNP_TIMEOUT) |       \
   CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_TIMEOUT) | CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_BRESP) |     \
   CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_RCTL_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_BCTL_PAR) | \
   CKB_HN_FAULT_BIT(CKB_HN_FC_SF_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_BUF_PAR) |            \
   CKB_HN_FAULT_BIT(CKB_HN_FC_EGR_PAR))

/* Classes that take the named agent's link down */
#define CKB_HN_CONTAIN_CODES                                                      \
  (CKB_HN_FAULT_BIT(CKB_HN_FC_REQ_HDR_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_SRSP_HDR_PAR) |  \
   CKB_HN_FAULT_BIT(CKB_HN_FC_DATI_HDR_PAR) | CKB_HN_FAULT_BIT(CKB_HN_FC_NO_CREDIT) |    \
   CKB_HN_FAULT_BIT(CKB_HN_FC_SNP_TAG) | CKB_HN_FAULT_BIT(CKB_HN_FC_SNP_TIMEOUT))

/* The same, with an outbound header fault reported by the agent's own port */
#define CKB_HN_PORT_CONTAIN_CODES \
  (CKB_HN_CONTAIN_CODES | CKB_HN_FAULT_BIT(CKB_HN_FC_EGR_PAR))

/* Classes that take every link down until reset */
#define CKB_HN_STOP_CODES \
  (CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_BRESP) | CKB_HN_FAULT_BIT(CKB_HN_FC_MEM_BCTL_PAR))

/* Injection points for INJ_CTRL */
#define CKB_HN_INJ_REQ               0u
#define CKB_HN_INJ_DATI              1u
#define CKB_HN_INJ_SRSP              2u
#define CKB_HN_INJ_SNP               3u
#define CKB_HN_INJ_RSP               4u
#define CKB_HN_INJ_DATO              5u
#define CKB_HN_INJ_MEM_R             6u
#define CKB_HN_INJ_MEM_B             7u
#define CKB_HN_INJ_MEM_W             8u
#define CKB_HN_INJ_MEM_AX            9u
#define CKB_HN_INJ_SF                10u
#define CKB_HN_INJ_DBUF              11u
#define CKB_HN_INJ_WBUF              12u
#define CKB_HN_INJ_RBUF              13u

#endif
