#include "ckb_iob_regs.h"
#include "ckb_pkg_table.h"

#define PKG_TABLE ckb_pkg_table
#define PKG_ENTRY struct ckb_pkg_entry
#define PKG_MAP CKB_PKG_MAP
#include "regs_check.h"

/* Header values under their package names */
static const struct named header[] = {
    {"RegId", CKB_REG_ID},
    {"RegState", CKB_REG_STATE},
    {"RegCmd", CKB_REG_CMD},
    {"RegRetryMax", CKB_REG_RETRY_MAX},
    {"RegFlushLimit", CKB_REG_FLUSH_LIMIT},
    {"RegTimeout", CKB_REG_TIMEOUT},
    {"RegTickDiv", CKB_REG_TICK_DIV},
    {"RegFaultStatus", CKB_REG_FAULT_STATUS},
    {"RegFaultPromote", CKB_REG_FAULT_PROMOTE},
    {"RegFaultIrqEn", CKB_REG_FAULT_IRQ_EN},
    {"RegFaultFirst", CKB_REG_FAULT_FIRST},
    {"RegInjCtrl", CKB_REG_INJ_CTRL},
    {"RegDomFailedLo", CKB_REG_DOM_FAILED_LO},
    {"RegDomFailedHi", CKB_REG_DOM_FAILED_HI},
    {"RegShadowBase", CKB_REG_SHADOW_BASE},
    {"RegActiveBase", CKB_REG_ACTIVE_BASE},
    {"RegPortStride", CKB_REG_PORT_STRIDE},
    {"RegPortDmode", CKB_REG_PORT_DMODE},
    {"RegPortQos", CKB_REG_PORT_QOS},
    {"RegPortWinBase", CKB_REG_PORT_WIN_BASE},
    {"RegPortWinTarget", CKB_REG_PORT_WIN_TARGET},
    {"RegPortWinCfg", CKB_REG_PORT_WIN_CFG},
    {"RegWinStride", CKB_REG_WIN_STRIDE},
    {"IdMagic", CKB_ID_MAGIC},
    {"IdVersion", CKB_ID_VERSION},
    {"RetryMaxReset", CKB_RETRY_MAX_RESET},
    {"FlushLimitReset", CKB_FLUSH_LIMIT_RESET},
    {"TimeoutReset", CKB_TIMEOUT_RESET},
    {"TickDivReset", CKB_TICK_DIV_RESET},
    {"NumDom", CKB_NUM_DOM},
    {"NumWin", CKB_NUM_WIN},
    {"DMODE_PER_ID", CKB_DMODE_PER_ID},
    {"DMODE_PER_PORT", CKB_DMODE_PER_PORT},
    {"DMODE_RELAXED", CKB_DMODE_RELAXED},
    {"STATE_RUN", CKB_STATE_RUN},
    {"STATE_FLUSH", CKB_STATE_FLUSH},
    {"STATE_SAFE", CKB_STATE_SAFE},
    {"APPLY_IDLE", CKB_APPLY_IDLE},
    {"APPLY_BUSY", CKB_APPLY_BUSY},
    {"APPLY_DONE", CKB_APPLY_DONE},
    {"APPLY_REJECTED", CKB_APPLY_REJECTED},
    {"APPLY_ABORTED", CKB_APPLY_ABORTED},
    {"FC_NONE", CKB_FC_NONE},
    {"FC_AW_ADDR_PAR", CKB_FC_AW_ADDR_PAR},
    {"FC_AW_CTL_PAR", CKB_FC_AW_CTL_PAR},
    {"FC_AR_ADDR_PAR", CKB_FC_AR_ADDR_PAR},
    {"FC_AR_CTL_PAR", CKB_FC_AR_CTL_PAR},
    {"FC_W_PAR", CKB_FC_W_PAR},
    {"FC_WBUF_PAR", CKB_FC_WBUF_PAR},
    {"FC_ROB_PAR", CKB_FC_ROB_PAR},
    {"FC_DATI_PAR", CKB_FC_DATI_PAR},
    {"FC_SNP_HDR_PAR", CKB_FC_SNP_HDR_PAR},
    {"FC_RSP_HDR_PAR", CKB_FC_RSP_HDR_PAR},
    {"FC_DATI_HDR_PAR", CKB_FC_DATI_HDR_PAR},
    {"FC_REQ_EGR_PAR", CKB_FC_REQ_EGR_PAR},
    {"FC_DATO_HDR_PAR", CKB_FC_DATO_HDR_PAR},
    {"FC_DATO_DATA_PAR", CKB_FC_DATO_DATA_PAR},
    {"FC_SRSP_EGR_PAR", CKB_FC_SRSP_EGR_PAR},
    {"FC_B_EGR_PAR", CKB_FC_B_EGR_PAR},
    {"FC_R_HDR_PAR", CKB_FC_R_HDR_PAR},
    {"FC_R_DATA_PAR", CKB_FC_R_DATA_PAR},
    {"FC_TO_GRANT", CKB_FC_TO_GRANT},
    {"FC_TO_WACK", CKB_FC_TO_WACK},
    {"FC_TO_RDATA", CKB_FC_TO_RDATA},
    {"FC_WDOG", CKB_FC_WDOG},
    {"FC_PROTO", CKB_FC_PROTO},
    {"FC_LINK_LOST", CKB_FC_LINK_LOST},
    {"FC_WIN_MISS", CKB_FC_WIN_MISS},
    {"FC_GRANT_ERR", CKB_FC_GRANT_ERR},
    {"FC_WACK_ERR", CKB_FC_WACK_ERR},
    {"FC_WLAST", CKB_FC_WLAST},
    {"FatalDefault", CKB_FATAL_DEFAULT},
    {"ForcedEndCodes", CKB_FORCED_END_CODES},
    {"INJ_AW", CKB_INJ_AW},
    {"INJ_W", CKB_INJ_W},
    {"INJ_AR", CKB_INJ_AR},
    {"INJ_SNP", CKB_INJ_SNP},
    {"INJ_RSP", CKB_INJ_RSP},
    {"INJ_DATI", CKB_INJ_DATI},
    {"INJ_REQ", CKB_INJ_REQ},
    {"INJ_DATO", CKB_INJ_DATO},
    {"INJ_SRSP", CKB_INJ_SRSP},
    {"INJ_B", CKB_INJ_B},
    {"INJ_R", CKB_INJ_R},
    {"INJ_WBUF", CKB_INJ_WBUF},
    {"INJ_ROB", CKB_INJ_ROB},
    {"INJ_TMO", CKB_INJ_TMO},
    {"INJ_WDOG", CKB_INJ_WDOG},
};

static unsigned long qos_reset(unsigned long ports) {
  return (1ul << CKB_QOS_WEIGHT_SHIFT) |
         ((package_value("NumWrTrk") / ports) << CKB_QOS_WR_TRK_CAP_SHIFT) |
         ((package_value("NumRdTrk") / ports) << CKB_QOS_RD_TRK_CAP_SHIFT) |
         ((package_value("NumWrSlot") / ports) << CKB_QOS_WR_SLOT_CAP_SHIFT) |
         ((package_value("NumRdSlot") / ports) << CKB_QOS_RD_SLOT_CAP_SHIFT);
}

/* FIELDS AND RESET VALUES */
static void check_fields(void) {
  unsigned long addr_width = package_value("AddrW");
  unsigned long granule = package_value("WinGranW");

  check_equal("ID reset, one port", CKB_ID_RESET_X1,
              (CKB_ID_MAGIC << CKB_ID_MAGIC_SHIFT) | (1ul << CKB_ID_PORTS_SHIFT) | CKB_ID_VERSION);
  check_equal("ID reset, four ports", CKB_ID_RESET_X4,
              (CKB_ID_MAGIC << CKB_ID_MAGIC_SHIFT) | (4ul << CKB_ID_PORTS_SHIFT) | CKB_ID_VERSION);
  check_equal("release in ID", CKB_ID_VERSION,
              (CKB_IOB_RELEASE_MAJOR << 4) | CKB_IOB_RELEASE_MINOR);

  check_equal("QOS write tracker cap mask", CKB_QOS_WR_TRK_CAP_MASK,
              field_mask(package_value("TrkW"), CKB_QOS_WR_TRK_CAP_SHIFT));
  check_equal("QOS read tracker cap mask", CKB_QOS_RD_TRK_CAP_MASK,
              field_mask(package_value("TrkW"), CKB_QOS_RD_TRK_CAP_SHIFT));
  check_equal("QOS write slot cap mask", CKB_QOS_WR_SLOT_CAP_MASK,
              field_mask(package_value("WrSlotW"), CKB_QOS_WR_SLOT_CAP_SHIFT));
  check_equal("QOS read slot cap mask", CKB_QOS_RD_SLOT_CAP_MASK,
              field_mask(package_value("RdSlotW") + 1, CKB_QOS_RD_SLOT_CAP_SHIFT));
  check_equal("QOS reset, one port", CKB_QOS_RESET_X1, qos_reset(1));
  check_equal("QOS reset, four ports", CKB_QOS_RESET_X4, qos_reset(4));

  check_equal("window granule", CKB_WIN_ADDR_SHIFT, granule);
  check_equal("window base mask", CKB_WIN_BASE_MASK,
              field_mask(package_value("WinBaseW"), 0));
  check_equal("window target mask", CKB_WIN_TARGET_MASK,
              field_mask(package_value("WinBaseW"), 0));
  check_equal("smallest window", CKB_WIN_SIZE_LOG2_MIN, granule);
  check_equal("largest window", CKB_WIN_SIZE_LOG2_MAX, addr_width);
  check_equal("window 0 CFG reset", CKB_WIN0_CFG_RESET,
              CKB_WIN_CFG_EN | (addr_width << CKB_WIN_CFG_SIZE_SHIFT));
  check_equal("window size field", CKB_WIN_CFG_SIZE_MASK, field_mask(6, CKB_WIN_CFG_SIZE_SHIFT));

  check_equal("FAULT_FIRST code mask", CKB_FAULT_FIRST_CODE_MASK,
              field_mask(package_value("FaultCodeW"), CKB_FAULT_FIRST_CODE_SHIFT));
  check(CKB_FC_WLAST < package_value("NumFaultCodes"), "fault codes fit FAULT_STATUS",
        CKB_FC_WLAST, package_value("NumFaultCodes"));
  check_equal("DOM_FAILED covers every domain", 2ul * 32ul, CKB_NUM_DOM);
}

/* LAYOUT */
static void check_layout(void) {
  unsigned long offsets[64];
  size_t count = 0;
  unsigned long last_window = CKB_REG_WIN(CKB_NUM_WIN - 1, CKB_REG_PORT_WIN_CFG);

  check(last_window + 4u <= CKB_REG_PORT_STRIDE, "windows fit the port block", last_window,
        CKB_REG_PORT_STRIDE);
  check(CKB_REG_SHADOW(4, 0) <= CKB_REG_ACTIVE_BASE, "four shadow blocks fit", CKB_REG_SHADOW(4, 0),
        CKB_REG_ACTIVE_BASE);
  check(CKB_REG_ACTIVE(4, 0) <= 0x1000u, "four active blocks fit the APB space",
        CKB_REG_ACTIVE(4, 0), 0x1000u);

  offsets[count++] = CKB_REG_PORT_DMODE;
  offsets[count++] = CKB_REG_PORT_QOS;
  for (unsigned long w = 0; w < CKB_NUM_WIN; w++) {
    offsets[count++] = CKB_REG_WIN(w, CKB_REG_PORT_WIN_BASE);
    offsets[count++] = CKB_REG_WIN(w, CKB_REG_PORT_WIN_TARGET);
    offsets[count++] = CKB_REG_WIN(w, CKB_REG_PORT_WIN_CFG);
  }
  for (size_t i = 0; i < count; i++) {
    check((offsets[i] & 3u) == 0, "port register word aligned", offsets[i], 0);
    for (size_t j = 0; j < i; j++) {
      check(offsets[i] != offsets[j], "port registers distinct", offsets[i], offsets[j]);
    }
  }
}

int main(void) {
  check_names(header, COUNT(header));
  check_fields();
  check_layout();
  return report("regs_offsets");
}
