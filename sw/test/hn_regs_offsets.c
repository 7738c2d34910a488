#include "ckb_hn_pkg_table.h"
#include "ckb_hn_regs.h"

#define PKG_TABLE ckb_hn_pkg_table
#define PKG_ENTRY struct ckb_hn_pkg_entry
#define PKG_MAP CKB_HN_PKG_MAP
#include "regs_check.h"

/* Header values under their package names */
static const struct named header[] = {
    {"HnRegId", CKB_HN_REG_ID},
    {"HnRegStatus", CKB_HN_REG_STATUS},
    {"HnRegLinkStatus", CKB_HN_REG_LINK_STATUS},
    {"HnRegAgentOffline", CKB_HN_REG_AGENT_OFFLINE},
    {"HnRegRangeBase", CKB_HN_REG_RANGE_BASE},
    {"HnRegRangeLimit", CKB_HN_REG_RANGE_LIMIT},
    {"HnRegLockBase", CKB_HN_REG_LOCK_BASE},
    {"HnRegLockLimit", CKB_HN_REG_LOCK_LIMIT},
    {"HnRegSnpTimeout", CKB_HN_REG_SNP_TIMEOUT},
    {"HnRegMemTimeout", CKB_HN_REG_MEM_TIMEOUT},
    {"HnRegTickDiv", CKB_HN_REG_TICK_DIV},
    {"HnRegFaultStatus", CKB_HN_REG_FAULT_STATUS},
    {"HnRegFaultPromote", CKB_HN_REG_FAULT_PROMOTE},
    {"HnRegFaultIrqEn", CKB_HN_REG_FAULT_IRQ_EN},
    {"HnRegFaultFirst", CKB_HN_REG_FAULT_FIRST},
    {"HnRegInjCtrl", CKB_HN_REG_INJ_CTRL},
    {"HnRegStaleCount", CKB_HN_REG_STALE_COUNT},
    {"HnRegEvictCount", CKB_HN_REG_EVICT_COUNT},
    {"HnRegRefuseCount", CKB_HN_REG_REFUSE_COUNT},
    {"HnRegLockGrantCount", CKB_HN_REG_LOCK_GRANT_COUNT},
    {"HnRegLockErrCount", CKB_HN_REG_LOCK_ERR_COUNT},
    {"HnRegTrkCapBase", CKB_HN_REG_TRK_CAP_BASE},
    {"HnRegTrkCapStride", CKB_HN_REG_TRK_CAP_STRIDE},
    {"HnRegWrCapBase", CKB_HN_REG_WR_CAP_BASE},
    {"HnRegWrCapStride", CKB_HN_REG_WR_CAP_STRIDE},
    {"HnIdMagic", CKB_HN_ID_MAGIC},
    {"HnIdVersion", CKB_HN_ID_VERSION},
    {"HnIdVersionLsb", CKB_HN_ID_VERSION_SHIFT},
    {"HnIdAgentsLsb", CKB_HN_ID_AGENTS_SHIFT},
    {"HnIdMagicLsb", CKB_HN_ID_MAGIC_SHIFT},
    {"HnStatusInitDoneBit", CKB_HN_STATUS_INIT_DONE_BIT},
    {"HnStatusMemStopBit", CKB_HN_STATUS_MEM_STOP_BIT},
    {"HnLinkUpLsb", CKB_HN_LINK_UP_SHIFT},
    {"HnLinkDownLsb", CKB_HN_LINK_DOWN_SHIFT},
    {"HnFirstCodeLsb", CKB_HN_FAULT_FIRST_CODE_SHIFT},
    {"HnFirstIndexLsb", CKB_HN_FAULT_FIRST_INDEX_SHIFT},
    {"HnFirstLostBit", CKB_HN_FAULT_FIRST_LOST_BIT},
    {"HnFirstValidBit", CKB_HN_FAULT_FIRST_VALID_BIT},
    {"HnInjPointLsb", CKB_HN_INJ_CTRL_POINT_SHIFT},
    {"HnInjBitLsb", CKB_HN_INJ_CTRL_BIT_SHIFT},
    {"HnInjAgentLsb", CKB_HN_INJ_CTRL_AGENT_SHIFT},
    {"HnInjArmBit", CKB_HN_INJ_CTRL_ARM_BIT},
    {"RangeBaseReset", CKB_HN_RANGE_BASE_RESET},
    {"RangeLimitReset", CKB_HN_RANGE_LIMIT_RESET},
    {"LockBaseReset", CKB_HN_LOCK_BASE_RESET},
    {"LockLimitReset", CKB_HN_LOCK_LIMIT_RESET},
    {"SnpTimeoutReset", CKB_HN_SNP_TIMEOUT_RESET},
    {"MemTimeoutReset", CKB_HN_MEM_TIMEOUT_RESET},
    {"HnTickDivReset", CKB_HN_TICK_DIV_RESET},
    {"HnTrkCapReset", CKB_HN_TRK_CAP_RESET},
    {"HnTrkCapMax", CKB_HN_TRK_CAP_MAX},
    {"HnWrCapReset", CKB_HN_WR_CAP_RESET},
    {"HnFaultPromoteReset", CKB_HN_FAULT_PROMOTE_RESET},
    {"HnFaultIrqEnReset", CKB_HN_FAULT_IRQ_EN_RESET},
    {"HnAgentOfflineReset", CKB_HN_AGENT_OFFLINE_RESET},
    {"HnInjCtrlReset", CKB_HN_INJ_CTRL_RESET},
    {"HnFatalDefault", CKB_HN_FATAL_DEFAULT},
    {"HnContainCodes", CKB_HN_CONTAIN_CODES},
    {"HnPortContainCodes", CKB_HN_PORT_CONTAIN_CODES},
    {"HnStopCodes", CKB_HN_STOP_CODES},
    {"HFC_NONE", CKB_HN_FC_NONE},
    {"HFC_REQ_HDR_PAR", CKB_HN_FC_REQ_HDR_PAR},
    {"HFC_SRSP_HDR_PAR", CKB_HN_FC_SRSP_HDR_PAR},
    {"HFC_DATI_HDR_PAR", CKB_HN_FC_DATI_HDR_PAR},
    {"HFC_DATI_DATA_PAR", CKB_HN_FC_DATI_DATA_PAR},
    {"HFC_NO_CREDIT", CKB_HN_FC_NO_CREDIT},
    {"HFC_SNP_TAG", CKB_HN_FC_SNP_TAG},
    {"HFC_SNP_TIMEOUT", CKB_HN_FC_SNP_TIMEOUT},
    {"HFC_MEM_TIMEOUT", CKB_HN_FC_MEM_TIMEOUT},
    {"HFC_MEM_BRESP", CKB_HN_FC_MEM_BRESP},
    {"HFC_MEM_RRESP", CKB_HN_FC_MEM_RRESP},
    {"HFC_MEM_RDATA_PAR", CKB_HN_FC_MEM_RDATA_PAR},
    {"HFC_MEM_RCTL_PAR", CKB_HN_FC_MEM_RCTL_PAR},
    {"HFC_MEM_BCTL_PAR", CKB_HN_FC_MEM_BCTL_PAR},
    {"HFC_SF_PAR", CKB_HN_FC_SF_PAR},
    {"HFC_BUF_PAR", CKB_HN_FC_BUF_PAR},
    {"HFC_EGR_PAR", CKB_HN_FC_EGR_PAR},
    {"HFC_STALE", CKB_HN_FC_STALE},
    {"HFC_LOCK_ERR", CKB_HN_FC_LOCK_ERR},
    {"HFC_RANGE", CKB_HN_FC_RANGE},
    {"HINJ_REQ", CKB_HN_INJ_REQ},
    {"HINJ_DATI", CKB_HN_INJ_DATI},
    {"HINJ_SRSP", CKB_HN_INJ_SRSP},
    {"HINJ_SNP", CKB_HN_INJ_SNP},
    {"HINJ_RSP", CKB_HN_INJ_RSP},
    {"HINJ_DATO", CKB_HN_INJ_DATO},
    {"HINJ_MEM_R", CKB_HN_INJ_MEM_R},
    {"HINJ_MEM_B", CKB_HN_INJ_MEM_B},
    {"HINJ_MEM_W", CKB_HN_INJ_MEM_W},
    {"HINJ_MEM_AX", CKB_HN_INJ_MEM_AX},
    {"HINJ_SF", CKB_HN_INJ_SF},
    {"HINJ_DBUF", CKB_HN_INJ_DBUF},
    {"HINJ_WBUF", CKB_HN_INJ_WBUF},
    {"HINJ_RBUF", CKB_HN_INJ_RBUF},
};

/* FIELDS AND RESET VALUES */
static void check_fields(void) {
  unsigned long agents = package_value("MaxAgents");
  unsigned long page_width = package_value("PageNumW");

  check_equal("ID reset, four agents", CKB_HN_ID_RESET(4ul),
              (CKB_HN_ID_MAGIC << CKB_HN_ID_MAGIC_SHIFT) | (4ul << CKB_HN_ID_AGENTS_SHIFT) |
                  CKB_HN_ID_VERSION);
  check_equal("ID version mask", CKB_HN_ID_VERSION_MASK, field_mask(8, CKB_HN_ID_VERSION_SHIFT));
  check_equal("ID agents mask", CKB_HN_ID_AGENTS_MASK, field_mask(8, CKB_HN_ID_AGENTS_SHIFT));
  check_equal("ID magic mask", CKB_HN_ID_MAGIC_MASK, field_mask(16, CKB_HN_ID_MAGIC_SHIFT));
  check(CKB_HN_ID_MAGIC != 0xCB10u, "ID magic differs from the bridge's", CKB_HN_ID_MAGIC,
        0xCB10u);

  check_equal("STATUS reset walk bit", CKB_HN_STATUS_INIT_DONE,
              1ul << CKB_HN_STATUS_INIT_DONE_BIT);
  check_equal("STATUS memory stop bit", CKB_HN_STATUS_MEM_STOP, 1ul << CKB_HN_STATUS_MEM_STOP_BIT);

  check_equal("agent count", CKB_HN_MAX_AGENTS, agents);
  check_equal("LINK_STATUS up mask", CKB_HN_LINK_UP_MASK, field_mask(agents, CKB_HN_LINK_UP_SHIFT));
  check_equal("LINK_STATUS down mask", CKB_HN_LINK_DOWN_MASK,
              field_mask(agents, CKB_HN_LINK_DOWN_SHIFT));
  check_equal("AGENT_OFFLINE mask", CKB_HN_AGENT_OFFLINE_MASK, field_mask(agents, 0));

  check_equal("page size", CKB_HN_PAGE_SHIFT, package_value("PageW"));
  check_equal("page field mask", CKB_HN_PAGE_MASK, field_mask(page_width, 0));
  check_equal("pages cover the address", page_width + CKB_HN_PAGE_SHIFT, package_value("AddrW"));
  check_equal("served range ends at the last page", CKB_HN_RANGE_LIMIT_RESET, CKB_HN_PAGE_MASK);
  check(CKB_HN_LOCK_LIMIT_RESET < CKB_HN_LOCK_BASE_RESET, "lock window empty at reset",
        CKB_HN_LOCK_LIMIT_RESET, CKB_HN_LOCK_BASE_RESET);

  check_equal("timeout mask", CKB_HN_TIMEOUT_MASK, field_mask(package_value("HnTimeoutW"), 0));
  check_equal("TICK_DIV mask", CKB_HN_TICK_DIV_MASK, field_mask(package_value("HnTickDivW"), 0));

  check_equal("TRK_CAP width", package_value("HnTrkCapW"), package_value("ReqTrkW") + 1);
  check_equal("TRK_CAP mask", CKB_HN_TRK_CAP_MASK, field_mask(package_value("HnTrkCapW"), 0));
  check_equal("TRK_CAP maximum", CKB_HN_TRK_CAP_MAX, package_value("NumReqTrk"));
  check(CKB_HN_TRK_CAP_RESET <= CKB_HN_TRK_CAP_MAX, "TRK_CAP reset within the maximum",
        CKB_HN_TRK_CAP_RESET, CKB_HN_TRK_CAP_MAX);

  check_equal("WR_CAP maximum fits the mask", CKB_HN_WR_CAP_MAX & ~CKB_HN_WR_CAP_MASK, 0);
  check((CKB_HN_WR_CAP_MASK >> 1) < CKB_HN_WR_CAP_MAX, "WR_CAP mask no wider than the maximum",
        CKB_HN_WR_CAP_MASK, CKB_HN_WR_CAP_MAX);
  check(CKB_HN_WR_CAP_RESET <= CKB_HN_WR_CAP_MAX, "WR_CAP reset within the maximum",
        CKB_HN_WR_CAP_RESET, CKB_HN_WR_CAP_MAX);

  check_equal("counter maximum", CKB_HN_COUNT_MAX, field_mask(package_value("HnCountW"), 0));

  check_equal("FAULT_FIRST code mask", CKB_HN_FAULT_FIRST_CODE_MASK,
              field_mask(package_value("HnFaultCodeW"), CKB_HN_FAULT_FIRST_CODE_SHIFT));
  check_equal("FAULT_FIRST index mask", CKB_HN_FAULT_FIRST_INDEX_MASK,
              field_mask(package_value("HnFaultIndexW"), CKB_HN_FAULT_FIRST_INDEX_SHIFT));
  check_equal("FAULT_FIRST lost", CKB_HN_FAULT_FIRST_LOST, 1ul << CKB_HN_FAULT_FIRST_LOST_BIT);
  check_equal("FAULT_FIRST valid", CKB_HN_FAULT_FIRST_VALID, 1ul << CKB_HN_FAULT_FIRST_VALID_BIT);
  check(CKB_HN_FC_RANGE < package_value("HnNumFaultCodes"), "fault codes fit FAULT_STATUS",
        CKB_HN_FC_RANGE, package_value("HnNumFaultCodes"));
  check_equal("FAULT_STATUS width", package_value("HnNumFaultCodes"), 32);

  check_equal("INJ_CTRL point mask", CKB_HN_INJ_CTRL_POINT_MASK,
              field_mask(package_value("HnInjPointW"), CKB_HN_INJ_CTRL_POINT_SHIFT));
  check_equal("INJ_CTRL bit mask", CKB_HN_INJ_CTRL_BIT_MASK,
              field_mask(package_value("HnInjBitW"), CKB_HN_INJ_CTRL_BIT_SHIFT));
  check_equal("INJ_CTRL agent mask", CKB_HN_INJ_CTRL_AGENT_MASK,
              field_mask(package_value("AgentW"), CKB_HN_INJ_CTRL_AGENT_SHIFT));
  check_equal("INJ_CTRL arm", CKB_HN_INJ_CTRL_ARM, 1ul << CKB_HN_INJ_CTRL_ARM_BIT);
  check(CKB_HN_INJ_RBUF <= (CKB_HN_INJ_CTRL_POINT_MASK >> CKB_HN_INJ_CTRL_POINT_SHIFT),
        "injection points fit INJ_CTRL", CKB_HN_INJ_RBUF, CKB_HN_INJ_CTRL_POINT_MASK);

  check_equal("fatal classes within the status", CKB_HN_FATAL_DEFAULT & ~field_mask(32, 0), 0);
  check_equal("contained classes are fatal", CKB_HN_PORT_CONTAIN_CODES & ~CKB_HN_FATAL_DEFAULT, 0);
  check_equal("stop classes are fatal", CKB_HN_STOP_CODES & ~CKB_HN_FATAL_DEFAULT, 0);
}

/* FIELDS OF ONE REGISTER DO NOT OVERLAP */
static void check_disjoint(const char *what, const unsigned long *masks, size_t count) {
  for (size_t i = 0; i < count; i++) {
    for (size_t j = 0; j < i; j++) {
      check((masks[i] & masks[j]) == 0, what, masks[i], masks[j]);
    }
  }
}

static void check_overlaps(void) {
  const unsigned long id[] = {CKB_HN_ID_VERSION_MASK, CKB_HN_ID_AGENTS_MASK, CKB_HN_ID_MAGIC_MASK};
  const unsigned long status[] = {CKB_HN_STATUS_INIT_DONE, CKB_HN_STATUS_MEM_STOP};
  const unsigned long link[] = {CKB_HN_LINK_UP_MASK, CKB_HN_LINK_DOWN_MASK};
  const unsigned long first[] = {CKB_HN_FAULT_FIRST_CODE_MASK, CKB_HN_FAULT_FIRST_INDEX_MASK,
                                 CKB_HN_FAULT_FIRST_LOST, CKB_HN_FAULT_FIRST_VALID};
  const unsigned long inj[] = {CKB_HN_INJ_CTRL_POINT_MASK, CKB_HN_INJ_CTRL_BIT_MASK,
                               CKB_HN_INJ_CTRL_AGENT_MASK, CKB_HN_INJ_CTRL_ARM};

  check_disjoint("ID fields overlap", id, COUNT(id));
  check_disjoint("STATUS fields overlap", status, COUNT(status));
  check_disjoint("LINK_STATUS fields overlap", link, COUNT(link));
  check_disjoint("FAULT_FIRST fields overlap", first, COUNT(first));
  check_disjoint("INJ_CTRL fields overlap", inj, COUNT(inj));
}

/* LAYOUT */
static void check_layout(void) {
  const unsigned long offsets[] = {
      CKB_HN_REG_ID,           CKB_HN_REG_STATUS,          CKB_HN_REG_LINK_STATUS,
      CKB_HN_REG_AGENT_OFFLINE, CKB_HN_REG_RANGE_BASE,     CKB_HN_REG_RANGE_LIMIT,
      CKB_HN_REG_LOCK_BASE,    CKB_HN_REG_LOCK_LIMIT,      CKB_HN_REG_SNP_TIMEOUT,
      CKB_HN_REG_MEM_TIMEOUT,  CKB_HN_REG_TICK_DIV,        CKB_HN_REG_FAULT_STATUS,
      CKB_HN_REG_FAULT_PROMOTE, CKB_HN_REG_FAULT_IRQ_EN,   CKB_HN_REG_FAULT_FIRST,
      CKB_HN_REG_INJ_CTRL,     CKB_HN_REG_STALE_COUNT,     CKB_HN_REG_EVICT_COUNT,
      CKB_HN_REG_REFUSE_COUNT, CKB_HN_REG_LOCK_GRANT_COUNT, CKB_HN_REG_LOCK_ERR_COUNT,
  };
  unsigned long cap_block = CKB_HN_MAX_AGENTS * CKB_HN_REG_TRK_CAP_STRIDE;

  for (size_t i = 0; i < COUNT(offsets); i++) {
    check((offsets[i] & 3u) == 0, "register word aligned", offsets[i], 0);
    check(offsets[i] < CKB_HN_REG_TRK_CAP_BASE, "register below the tracker caps", offsets[i],
          CKB_HN_REG_TRK_CAP_BASE);
    for (size_t j = 0; j < i; j++) {
      check(offsets[i] != offsets[j], "registers distinct", offsets[i], offsets[j]);
    }
  }
  check_equal("TRK_CAP stride is one word", CKB_HN_REG_TRK_CAP_STRIDE, 4);
  check_equal("TRK_CAP block aligned to its size", CKB_HN_REG_TRK_CAP_BASE % cap_block, 0);
  check(CKB_HN_REG_TRK_CAP(CKB_HN_MAX_AGENTS) <= 0x1000u, "TRK_CAP block fits the APB space",
        CKB_HN_REG_TRK_CAP(CKB_HN_MAX_AGENTS), 0x1000u);
  check_equal("WR_CAP stride is one word", CKB_HN_REG_WR_CAP_STRIDE, 4);
  check_equal("WR_CAP block aligned to its size", CKB_HN_REG_WR_CAP_BASE % cap_block, 0);
  check(CKB_HN_REG_WR_CAP_BASE >= CKB_HN_REG_TRK_CAP(CKB_HN_MAX_AGENTS),
        "WR_CAP block above the tracker caps", CKB_HN_REG_WR_CAP_BASE,
        CKB_HN_REG_TRK_CAP(CKB_HN_MAX_AGENTS));
  check(CKB_HN_REG_WR_CAP(CKB_HN_MAX_AGENTS) <= 0x1000u, "WR_CAP block fits the APB space",
        CKB_HN_REG_WR_CAP(CKB_HN_MAX_AGENTS), 0x1000u);
}

int main(void) {
  check_names(header, COUNT(header));
  check_fields();
  check_overlaps();
  check_layout();
  return report("hn_regs_offsets");
}
