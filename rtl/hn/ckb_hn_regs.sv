// Home node APB4 register file: configuration, link status, counters, fault log and injection.
module ckb_hn_regs
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_regs_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // CONFIGURATION
    output ckb_hn_cfg_t                            cfg_o,
    output logic        [NumAgents-1:0][ReqTrkW:0] trk_cap_next_o,  // caps from the next cycle on
    output logic        [NumAgents-1:0][ WrEntW:0] wr_cap_next_o,
    output logic        [NumAgents-1:0]            offline_o,

    // STATUS
    input logic [NumAgents-1:0] up_i,
    input logic [NumAgents-1:0] down_i,
    input logic                 init_done_i,

    // COUNTER EVENTS
    input logic stale_event_i,
    input logic evict_event_i,
    input logic refuse_event_i,
    input logic lgrant_event_i,
    input logic lock_err_event_i,

    // SAFETY UNIT
    output ckb_hn_log_ctl_t  log_ctl_o,
    input  ckb_hn_log_stat_t log_stat_i
);

  localparam int unsigned RegAddrW = 12;
  localparam int unsigned CapBlockW = AgentW + 2;  // address bits inside a cap block
  localparam int unsigned NumCounters = 5;
  localparam int unsigned IndexW = AgentW;

  localparam ckb_hn_cfg_t CfgReset = '{
      range_base: RangeBaseReset,
      range_limit: RangeLimitReset,
      lock_base: LockBaseReset,
      lock_limit: LockLimitReset,
      snp_timeout: SnpTimeoutReset,
      mem_timeout: MemTimeoutReset,
      tick_div: HnTickDivReset
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_STATUS,
    SEL_LINK_STATUS,
    SEL_AGENT_OFFLINE,
    SEL_RANGE_BASE,
    SEL_RANGE_LIMIT,
    SEL_LOCK_BASE,
    SEL_LOCK_LIMIT,
    SEL_SNP_TIMEOUT,
    SEL_MEM_TIMEOUT,
    SEL_TICK_DIV,
    SEL_FAULT_STATUS,
    SEL_FAULT_PROMOTE,
    SEL_FAULT_IRQ_EN,
    SEL_FAULT_FIRST,
    SEL_INJ_CTRL,
    SEL_COUNT,
    SEL_TRK_CAP,
    SEL_WR_CAP
  } reg_sel_e;

  typedef enum logic [2:0] {
    CNT_STALE = 3'd0,
    CNT_EVICT = 3'd1,
    CNT_REFUSE = 3'd2,
    CNT_LOCK_GRANT = 3'd3,
    CNT_LOCK_ERR = 3'd4
  } count_e;

  // FIELD PACKING
  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  function automatic logic [HnTrkCapW-1:0] cap_clamp(input logic [HnTrkCapW-1:0] value);
    return (value > HnTrkCapMax) ? HnTrkCapMax : value;
  endfunction

  function automatic logic [HnWrCapW-1:0] wr_cap_clamp(input logic [HnWrCapW-1:0] value);
    return (value > HnWrCapMax) ? HnWrCapMax : value;
  endfunction

  // DECODE
  logic     [RegAddrW-1:0] offset;
  reg_sel_e                sel_d;
  logic     [  IndexW-1:0] index_d;
  logic                    read_only_d;
  logic                    read_err_d;
  logic                    write_err_d;

  // The decode is taken in the setup phase and the access phase muxes live values, so a read
  // sees a write or a clear made by the transfer just before it.
  reg_sel_e                sel_q;
  logic     [  IndexW-1:0] index_q;
  logic                    write_err_q;

  assign offset = paddr_i;

  always_comb begin
    sel_d   = SEL_NONE;
    index_d = '0;
    unique case (offset)
      HnRegId: sel_d = SEL_ID;
      HnRegStatus: sel_d = SEL_STATUS;
      HnRegLinkStatus: sel_d = SEL_LINK_STATUS;
      HnRegAgentOffline: sel_d = SEL_AGENT_OFFLINE;
      HnRegRangeBase: sel_d = SEL_RANGE_BASE;
      HnRegRangeLimit: sel_d = SEL_RANGE_LIMIT;
      HnRegLockBase: sel_d = SEL_LOCK_BASE;
      HnRegLockLimit: sel_d = SEL_LOCK_LIMIT;
      HnRegSnpTimeout: sel_d = SEL_SNP_TIMEOUT;
      HnRegMemTimeout: sel_d = SEL_MEM_TIMEOUT;
      HnRegTickDiv: sel_d = SEL_TICK_DIV;
      HnRegFaultStatus: sel_d = SEL_FAULT_STATUS;
      HnRegFaultPromote: sel_d = SEL_FAULT_PROMOTE;
      HnRegFaultIrqEn: sel_d = SEL_FAULT_IRQ_EN;
      HnRegFaultFirst: sel_d = SEL_FAULT_FIRST;
      HnRegInjCtrl: sel_d = SEL_INJ_CTRL;
      HnRegStaleCount: begin
        sel_d   = SEL_COUNT;
        index_d = IndexW'(CNT_STALE);
      end
      HnRegEvictCount: begin
        sel_d   = SEL_COUNT;
        index_d = IndexW'(CNT_EVICT);
      end
      HnRegRefuseCount: begin
        sel_d   = SEL_COUNT;
        index_d = IndexW'(CNT_REFUSE);
      end
      HnRegLockGrantCount: begin
        sel_d   = SEL_COUNT;
        index_d = IndexW'(CNT_LOCK_GRANT);
      end
      HnRegLockErrCount: begin
        sel_d   = SEL_COUNT;
        index_d = IndexW'(CNT_LOCK_ERR);
      end
      default: sel_d = SEL_NONE;
    endcase

    // Tracker and write-entry caps, one word per agent present
    if ((offset[RegAddrW-1:CapBlockW] == HnRegTrkCapBase[RegAddrW-1:CapBlockW]) &&
        (offset[1:0] == 2'b00) && (32'(offset[CapBlockW-1:2]) < NumAgents)) begin
      sel_d   = SEL_TRK_CAP;
      index_d = offset[CapBlockW-1:2];
    end
    if ((offset[RegAddrW-1:CapBlockW] == HnRegWrCapBase[RegAddrW-1:CapBlockW]) &&
        (offset[1:0] == 2'b00) && (32'(offset[CapBlockW-1:2]) < NumAgents)) begin
      sel_d   = SEL_WR_CAP;
      index_d = offset[CapBlockW-1:2];
    end
  end

  assign read_only_d = (sel_d == SEL_ID) || (sel_d == SEL_STATUS) || (sel_d == SEL_LINK_STATUS) ||
                       (sel_d == SEL_FAULT_FIRST);
  assign read_err_d = (sel_d == SEL_NONE);
  assign write_err_d = (sel_d == SEL_NONE) || read_only_d;

  // REGISTERS
  ckb_hn_cfg_t cfg_q, cfg_d;
  logic [NumAgents-1:0][HnTrkCapW-1:0] trk_cap_q, trk_cap_d;
  logic [NumAgents-1:0][HnWrCapW-1:0] wr_cap_q, wr_cap_d;
  logic [NumAgents-1:0] offline_q, offline_d;
  logic [HnNumFaultCodes-1:0] promote_q, promote_d;
  logic [HnNumFaultCodes-1:0] irq_en_q, irq_en_d;
  logic [HnNumFaultCodes-1:0] status_clr_d;
  ckb_hn_inj_t inj_q, inj_d;  // armed is the one-cycle arm request
  logic [NumCounters-1:0][HnCountW-1:0] count_q, count_d;
  logic pready_q;
  logic pslverr_q, pslverr_d;

  // READ MUX
  logic [31:0] inj_word;
  logic [31:0] read_word;

  always_comb begin
    inj_word = '0;
    inj_word[HnInjPointLsb+:HnInjPointW] = inj_q.point;
    inj_word[HnInjBitLsb+:HnInjBitW] = inj_q.bit_idx;
    inj_word[HnInjAgentLsb+:AgentW] = inj_q.agent;
  end

  always_comb begin
    read_word = '0;
    unique case (sel_q)
      SEL_ID: begin
        read_word[HnIdMagicLsb+:16]  = HnIdMagic;
        read_word[HnIdAgentsLsb+:8]  = 8'(NumAgents);
        read_word[HnIdVersionLsb+:8] = HnIdVersion;
      end
      SEL_STATUS: begin
        read_word[HnStatusInitDoneBit] = init_done_i;
        read_word[HnStatusMemStopBit]  = log_stat_i.mem_stop;
      end
      SEL_LINK_STATUS: begin
        read_word[HnLinkUpLsb+:NumAgents]   = up_i;
        read_word[HnLinkDownLsb+:NumAgents] = down_i;
      end
      SEL_AGENT_OFFLINE: read_word[NumAgents-1:0] = offline_q;
      SEL_RANGE_BASE: read_word[PageNumW-1:0] = cfg_q.range_base;
      SEL_RANGE_LIMIT: read_word[PageNumW-1:0] = cfg_q.range_limit;
      SEL_LOCK_BASE: read_word[PageNumW-1:0] = cfg_q.lock_base;
      SEL_LOCK_LIMIT: read_word[PageNumW-1:0] = cfg_q.lock_limit;
      SEL_SNP_TIMEOUT: read_word[HnTimeoutW-1:0] = cfg_q.snp_timeout;
      SEL_MEM_TIMEOUT: read_word[HnTimeoutW-1:0] = cfg_q.mem_timeout;
      SEL_TICK_DIV: read_word[HnTickDivW-1:0] = cfg_q.tick_div;
      SEL_FAULT_STATUS: read_word = log_stat_i.status;
      SEL_FAULT_PROMOTE: read_word = promote_q;
      SEL_FAULT_IRQ_EN: read_word = irq_en_q;
      SEL_FAULT_FIRST: begin
        read_word[HnFirstCodeLsb+:HnFaultCodeW] = log_stat_i.first.code;
        read_word[HnFirstIndexLsb+:HnFaultIndexW] = log_stat_i.first.index;
        read_word[HnFirstLostBit] = log_stat_i.first_lost;
        read_word[HnFirstValidBit] = log_stat_i.first.valid;
      end
      SEL_INJ_CTRL: begin
        read_word = inj_word;
        read_word[HnInjArmBit] = log_stat_i.inj_armed;
      end
      SEL_COUNT: begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          if (index_q == IndexW'(c)) begin
            read_word = count_q[c];
          end
        end
      end
      SEL_TRK_CAP: begin
        for (int unsigned a = 0; a < NumAgents; a++) begin
          if (index_q == IndexW'(a)) begin
            read_word[HnTrkCapW-1:0] = trk_cap_q[a];
          end
        end
      end
      SEL_WR_CAP: begin
        for (int unsigned a = 0; a < NumAgents; a++) begin
          if (index_q == IndexW'(a)) begin
            read_word[HnWrCapW-1:0] = wr_cap_q[a];
          end
        end
      end
      default: read_word = '0;
    endcase
  end

  // APB
  // The decode and the error flag are loaded in every cycle with psel high, so a transfer
  // that overlaps reset still completes.
  logic access;
  logic write_commit;
  logic [31:0] wmask;

  assign access = psel_i && penable_i && pready_q;
  assign write_commit = access && pwrite_i && !write_err_q;
  assign wmask = strobe_mask(pstrb_i);

  always_comb begin
    pslverr_d = pslverr_q;
    if (psel_i) begin
      pslverr_d = pwrite_i ? write_err_d : read_err_d;
    end
  end

  // WRITES
  // Merge with the written register only, to keep the status inputs off the write path.
  logic [31:0] write_old;
  logic [31:0] merged;
  logic [NumCounters-1:0] count_clr;

  always_comb begin
    write_old = '0;
    unique case (sel_q)
      SEL_AGENT_OFFLINE: write_old[NumAgents-1:0] = offline_q;
      SEL_RANGE_BASE: write_old[PageNumW-1:0] = cfg_q.range_base;
      SEL_RANGE_LIMIT: write_old[PageNumW-1:0] = cfg_q.range_limit;
      SEL_LOCK_BASE: write_old[PageNumW-1:0] = cfg_q.lock_base;
      SEL_LOCK_LIMIT: write_old[PageNumW-1:0] = cfg_q.lock_limit;
      SEL_SNP_TIMEOUT: write_old[HnTimeoutW-1:0] = cfg_q.snp_timeout;
      SEL_MEM_TIMEOUT: write_old[HnTimeoutW-1:0] = cfg_q.mem_timeout;
      SEL_TICK_DIV: write_old[HnTickDivW-1:0] = cfg_q.tick_div;
      SEL_FAULT_PROMOTE: write_old = promote_q;
      SEL_FAULT_IRQ_EN: write_old = irq_en_q;
      SEL_INJ_CTRL: write_old = inj_word;
      SEL_TRK_CAP: begin
        for (int unsigned a = 0; a < NumAgents; a++) begin
          if (index_q == IndexW'(a)) begin
            write_old[HnTrkCapW-1:0] = trk_cap_q[a];
          end
        end
      end
      SEL_WR_CAP: begin
        for (int unsigned a = 0; a < NumAgents; a++) begin
          if (index_q == IndexW'(a)) begin
            write_old[HnWrCapW-1:0] = wr_cap_q[a];
          end
        end
      end
      default: write_old = '0;
    endcase
  end

  assign merged = (pwdata_i & wmask) | (write_old & ~wmask);

  always_comb begin
    cfg_d = cfg_q;
    trk_cap_d = trk_cap_q;
    wr_cap_d = wr_cap_q;
    offline_d = offline_q;
    promote_d = promote_q;
    irq_en_d = irq_en_q;
    status_clr_d = '0;
    inj_d = inj_q;
    inj_d.armed = 1'b0;
    count_clr = '0;

    if (write_commit) begin
      unique case (sel_q)
        SEL_AGENT_OFFLINE: offline_d = merged[NumAgents-1:0];
        SEL_RANGE_BASE: cfg_d.range_base = merged[PageNumW-1:0];
        SEL_RANGE_LIMIT: cfg_d.range_limit = merged[PageNumW-1:0];
        SEL_LOCK_BASE: cfg_d.lock_base = merged[PageNumW-1:0];
        SEL_LOCK_LIMIT: cfg_d.lock_limit = merged[PageNumW-1:0];
        SEL_SNP_TIMEOUT: cfg_d.snp_timeout = merged[HnTimeoutW-1:0];
        SEL_MEM_TIMEOUT: cfg_d.mem_timeout = merged[HnTimeoutW-1:0];
        SEL_TICK_DIV: cfg_d.tick_div = merged[HnTickDivW-1:0];
        SEL_FAULT_STATUS: status_clr_d = pwdata_i & wmask;
        SEL_FAULT_PROMOTE: promote_d = merged;
        SEL_FAULT_IRQ_EN: irq_en_d = merged;
        SEL_INJ_CTRL: begin
          inj_d.point   = ckb_hn_inj_point_e'(merged[HnInjPointLsb+:HnInjPointW]);
          inj_d.bit_idx = merged[HnInjBitLsb+:HnInjBitW];
          inj_d.agent   = merged[HnInjAgentLsb+:AgentW];
          inj_d.armed   = pstrb_i[HnInjArmBit>>3] && pwdata_i[HnInjArmBit];
        end
        SEL_COUNT: begin
          for (int unsigned c = 0; c < NumCounters; c++) begin
            if (index_q == IndexW'(c)) begin
              count_clr[c] = 1'b1;
            end
          end
        end
        SEL_TRK_CAP: begin
          for (int unsigned a = 0; a < NumAgents; a++) begin
            if (index_q == IndexW'(a)) begin
              trk_cap_d[a] = cap_clamp(merged[HnTrkCapW-1:0]);
            end
          end
        end
        SEL_WR_CAP: begin
          for (int unsigned a = 0; a < NumAgents; a++) begin
            if (index_q == IndexW'(a)) begin
              wr_cap_d[a] = wr_cap_clamp(merged[HnWrCapW-1:0]);
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // COUNTERS
  // A clear and an event in one cycle leave a count of one.
  logic [NumCounters-1:0] count_event;

  assign count_event[CNT_STALE] = stale_event_i;
  assign count_event[CNT_EVICT] = evict_event_i;
  assign count_event[CNT_REFUSE] = refuse_event_i;
  assign count_event[CNT_LOCK_GRANT] = lgrant_event_i;
  assign count_event[CNT_LOCK_ERR] = lock_err_event_i;

  always_comb begin
    for (int unsigned c = 0; c < NumCounters; c++) begin
      if (count_clr[c]) begin
        count_d[c] = HnCountW'(count_event[c]);
      end else if (count_event[c] && (count_q[c] != '1)) begin
        count_d[c] = count_q[c] + 1'b1;
      end else begin
        count_d[c] = count_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      trk_cap_q <= {NumAgents{HnTrkCapReset}};
      wr_cap_q <= {NumAgents{HnWrCapReset}};
      offline_q <= HnAgentOfflineReset[NumAgents-1:0];
      promote_q <= HnFaultPromoteReset;
      irq_en_q <= HnFaultIrqEnReset;
      inj_q <= '{armed: 1'b0, point: HINJ_REQ, agent: '0, bit_idx: '0};
      count_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      sel_q <= SEL_NONE;
      index_q <= '0;
      write_err_q <= 1'b1;
    end else begin
      cfg_q <= cfg_d;
      trk_cap_q <= trk_cap_d;
      wr_cap_q <= wr_cap_d;
      offline_q <= offline_d;
      promote_q <= promote_d;
      irq_en_q <= irq_en_d;
      inj_q <= inj_d;
      count_q <= count_d;
      pready_q <= 1'b1;
      pslverr_q <= pslverr_d;
      if (psel_i) begin
        sel_q <= sel_d;
        index_q <= index_d;
        write_err_q <= write_err_d;
      end
    end
  end

  // OUTPUTS
  assign pready_o = pready_q;
  assign prdata_o = read_word;
  assign pslverr_o = pslverr_q;
  assign cfg_o = cfg_q;
  // The scheduler registers its cap checks, so it takes each cap a cycle ahead to use it in the
  // cycle after the write, as every other unit does.
  assign trk_cap_next_o = trk_cap_d;
  assign wr_cap_next_o = wr_cap_d;
  assign offline_o = offline_q;
  // The clear is passed on in its access phase, so the safety unit applies it at the edge that
  // ends the phase, together with any fault of that cycle.
  assign log_ctl_o.status_clr = status_clr_d;
  assign log_ctl_o.promote = promote_q;
  assign log_ctl_o.irq_en = irq_en_q;
  assign log_ctl_o.inj_arm = inj_q;

  // Privilege attributes are not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSUME(apb_enable_needs_select, penable_i |-> psel_i)
  `CKB_ASSUME(apb_setup_before_access, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `CKB_ASSUME(apb_address_stable, (psel_i && !penable_i) |=> $stable(paddr_i))
  `CKB_ASSERT(a_arm_single_cycle, inj_q.armed |=> !inj_q.armed)
  `CKB_ASSERT(a_clear_single_cycle, (status_clr_d != '0) |=> (status_clr_d == '0))
  for (genvar a = 0; a < NumAgents; a++) begin : g_cap_checks
    `CKB_ASSERT(a_cap_range, trk_cap_q[a] <= HnTrkCapMax)
    `CKB_ASSERT(a_wr_cap_range, wr_cap_q[a] <= HnWrCapMax)
  end
  for (genvar c = 0; c < NumCounters; c++) begin : g_count_checks
    `CKB_ASSERT(a_count_monotonic, !$past(count_clr[c]) |-> (count_q[c] >= $past(count_q[c])))
  end
  `CKB_ASSERT_KNOWN(a_pready_known, pready_o)
  `CKB_ASSERT_KNOWN(a_pslverr_known, pslverr_o)
  `CKB_ASSERT_KNOWN(a_control_known, {offline_o, inj_q.armed, status_clr_d})

  `CKB_COVER(c_count_saturates, count_event[CNT_STALE] && (count_q[CNT_STALE] == '1))
  `CKB_COVER(c_cap_clamped,
             write_commit && (sel_q == SEL_TRK_CAP) && (merged[HnTrkCapW-1:0] > HnTrkCapMax))
  `CKB_COVER(c_wr_cap_clamped,
             write_commit && (sel_q == SEL_WR_CAP) && (merged[HnWrCapW-1:0] > HnWrCapMax))
  `CKB_COVER(c_write_error, access && pslverr_q)
  // verilator lint_on SYNCASYNCNET

endmodule
