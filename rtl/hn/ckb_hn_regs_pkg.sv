// Home node register map, fault classes and the signals between the safety unit and the registers.
package ckb_hn_regs_pkg;

  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  // REGISTER MAP (byte offsets on APB)
  localparam logic [11:0] HnRegId = 12'h000;
  localparam logic [11:0] HnRegStatus = 12'h004;
  localparam logic [11:0] HnRegLinkStatus = 12'h008;
  localparam logic [11:0] HnRegAgentOffline = 12'h00C;
  localparam logic [11:0] HnRegRangeBase = 12'h010;
  localparam logic [11:0] HnRegRangeLimit = 12'h014;
  localparam logic [11:0] HnRegLockBase = 12'h018;
  localparam logic [11:0] HnRegLockLimit = 12'h01C;
  localparam logic [11:0] HnRegSnpTimeout = 12'h020;
  localparam logic [11:0] HnRegMemTimeout = 12'h024;
  localparam logic [11:0] HnRegTickDiv = 12'h028;
  localparam logic [11:0] HnRegFaultStatus = 12'h030;
  localparam logic [11:0] HnRegFaultPromote = 12'h034;
  localparam logic [11:0] HnRegFaultIrqEn = 12'h038;
  localparam logic [11:0] HnRegFaultFirst = 12'h03C;
  localparam logic [11:0] HnRegInjCtrl = 12'h040;
  localparam logic [11:0] HnRegStaleCount = 12'h050;
  localparam logic [11:0] HnRegEvictCount = 12'h054;
  localparam logic [11:0] HnRegRefuseCount = 12'h058;
  localparam logic [11:0] HnRegLockGrantCount = 12'h05C;
  localparam logic [11:0] HnRegLockErrCount = 12'h060;
  localparam logic [11:0] HnRegTrkCapBase = 12'h100;  // plus agent times HnRegTrkCapStride
  localparam logic [11:0] HnRegTrkCapStride = 12'h004;
  localparam logic [11:0] HnRegWrCapBase = 12'h140;  // plus agent times HnRegWrCapStride
  localparam logic [11:0] HnRegWrCapStride = 12'h004;

  localparam logic [15:0] HnIdMagic = 16'hCB20;
  localparam logic [7:0] HnIdVersion = 8'h01;

  // FIELDS (lowest bit of each)
  localparam int unsigned HnIdVersionLsb = 0;
  localparam int unsigned HnIdAgentsLsb = 8;
  localparam int unsigned HnIdMagicLsb = 16;
  localparam int unsigned HnStatusInitDoneBit = 0;
  localparam int unsigned HnStatusMemStopBit = 1;
  localparam int unsigned HnLinkUpLsb = 0;
  localparam int unsigned HnLinkDownLsb = 16;
  localparam int unsigned HnFirstCodeLsb = 0;
  localparam int unsigned HnFirstIndexLsb = 8;
  localparam int unsigned HnFirstLostBit = 30;
  localparam int unsigned HnFirstValidBit = 31;
  localparam int unsigned HnInjPointLsb = 0;
  localparam int unsigned HnInjBitLsb = 8;
  localparam int unsigned HnInjAgentLsb = 24;
  localparam int unsigned HnInjArmBit = 31;

  // WIDTHS
  localparam int unsigned HnTrkCapW = ReqTrkW + 1;
  localparam int unsigned HnWrCapW = WrEntW + 1;
  localparam int unsigned HnTimeoutW = 8;
  localparam int unsigned HnTickDivW = 16;
  localparam int unsigned HnInjPointW = 4;
  localparam int unsigned HnInjBitW = 9;
  localparam int unsigned HnFaultIndexW = 8;
  localparam int unsigned HnCountW = 32;

  // RESET VALUES NOT GIVEN BY CKB_HN_PKG
  localparam logic [HnTrkCapW-1:0] HnTrkCapReset = 6'd32;
  localparam logic [HnTrkCapW-1:0] HnTrkCapMax = 6'd32;  // larger writes store this
  localparam logic [HnWrCapW-1:0] HnWrCapReset = 6'd32;
  localparam logic [HnWrCapW-1:0] HnWrCapMax = 6'd32;  // larger writes store this
  localparam logic [31:0] HnFaultPromoteReset = 32'h0000_0000;
  localparam logic [31:0] HnFaultIrqEnReset = 32'hFFFF_FFFF;
  localparam logic [31:0] HnAgentOfflineReset = 32'h0000_0000;
  localparam logic [31:0] HnInjCtrlReset = 32'h0000_0000;

  // FAULT CLASSES
  localparam logic [HnNumFaultCodes-1:0] HnFatalDefault =
      (32'd1 << HFC_REQ_HDR_PAR) | (32'd1 << HFC_SRSP_HDR_PAR) | (32'd1 << HFC_DATI_HDR_PAR) |
      (32'd1 << HFC_NO_CREDIT) | (32'd1 << HFC_SNP_TAG) | (32'd1 << HFC_SNP_TIMEOUT) |
      (32'd1 << HFC_MEM_TIMEOUT) | (32'd1 << HFC_MEM_BRESP) | (32'd1 << HFC_MEM_RCTL_PAR) |
      (32'd1 << HFC_MEM_BCTL_PAR) | (32'd1 << HFC_SF_PAR) | (32'd1 << HFC_BUF_PAR) |
      (32'd1 << HFC_EGR_PAR);

  // Codes that take the named agent's link down, from any unit
  localparam logic [HnNumFaultCodes-1:0] HnContainCodes =
      (32'd1 << HFC_REQ_HDR_PAR) | (32'd1 << HFC_SRSP_HDR_PAR) | (32'd1 << HFC_DATI_HDR_PAR) |
      (32'd1 << HFC_NO_CREDIT) | (32'd1 << HFC_SNP_TAG) | (32'd1 << HFC_SNP_TIMEOUT);

  // An outbound header fault contains the agent only when its own port reports it
  localparam logic [HnNumFaultCodes-1:0] HnPortContainCodes =
      HnContainCodes | (32'd1 << HFC_EGR_PAR);

  // Codes that take every link down until reset
  localparam logic [HnNumFaultCodes-1:0] HnStopCodes =
      (32'd1 << HFC_MEM_BRESP) | (32'd1 << HFC_MEM_BCTL_PAR);

  // FAULT SOURCES
  localparam int unsigned HnNumUnitSrc = 5;  // arb, trk, sf, mem, lock after the ports
  localparam int unsigned HnFaultPendDepth = 4;  // faults waiting per source

  typedef struct packed {
    ckb_hn_fault_e code;
    logic [HnFaultIndexW-1:0] index;
  } ckb_hn_fault_rec_t;

  // REGISTERS TO SAFETY UNIT
  typedef struct packed {
    logic [HnNumFaultCodes-1:0] status_clr;  // write one to clear, in the access phase
    logic [HnNumFaultCodes-1:0] promote;
    logic [HnNumFaultCodes-1:0] irq_en;
    ckb_hn_inj_t                inj_arm;     // armed for one cycle by an arm write
  } ckb_hn_log_ctl_t;

  // SAFETY UNIT TO REGISTERS
  typedef struct packed {
    logic [HnNumFaultCodes-1:0] status;
    ckb_hn_fault_t              first;
    logic                       first_lost;  // a fault event was lost since the status was clear
    logic                       inj_armed;
    logic                       mem_stop;    // every link held down until reset
  } ckb_hn_log_stat_t;

endpackage
