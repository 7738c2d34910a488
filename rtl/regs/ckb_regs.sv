// APB4 register file: shadow configuration, commands, status, fault log and injection.
module ckb_regs
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned ApbAddrW = 12
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    // APB
    input  logic       [     ApbAddrW-1:0]  paddr_i,
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic       [             31:0]  pwdata_i,
    input  logic       [              3:0]  pstrb_i,
    input  logic       [              2:0]  pprot_i,
    output logic                            pready_o,
    output logic       [             31:0]  prdata_o,
    output logic                            pslverr_o,

    // CONFIGURATION
    output ckb_port_cfg_t [NumPorts-1:0]    shadow_cfg_o,
    output logic       [     NumPorts-1:0]  shadow_written_o,   // written since the last transfer
    input  logic       [     NumPorts-1:0]  shadow_taken_i,     // transfer done, clear written
    input  ckb_port_cfg_t [NumPorts-1:0]    active_cfg_i,
    output ckb_glb_cfg_t                    glb_cfg_o,

    // COMMANDS
    output logic                            apply_o,
    output logic                            flush_o,
    output logic                            resume_o,
    output logic       [       NumDom-1:0]  dom_fail_clr_o,

    // STATUS
    input  ckb_state_e                      state_i,
    input  ckb_apply_e                      apply_status_i,
    input  logic                            link_up_i,
    input  logic                            forced_end_i,
    input  logic       [       NumDom-1:0]  dom_failed_i,

    // FAULTS
    output logic       [NumFaultCodes-1:0]  fault_clr_o,
    output logic       [NumFaultCodes-1:0]  fault_promote_o,
    output logic       [NumFaultCodes-1:0]  fault_irq_en_o,
    output logic                            inj_arm_o,
    output ckb_inj_point_e                  inj_point_o,
    output logic       [              8:0]  inj_bit_o,
    input  logic       [NumFaultCodes-1:0]  fault_status_i,
    input  ckb_fault_t                      fault_first_i,
    input  logic                            inj_armed_i
);

  `include "ckb_assert.svh"

  // RESET VALUES
  // Whole-space window, engine pools split evenly
  function automatic ckb_port_cfg_t port_cfg_reset();
    ckb_port_cfg_t cfg;
    cfg = '0;
    cfg.dmode = DMODE_PER_ID;
    cfg.qos.weight = 4'd1;
    cfg.qos.wr_trk_cap = TrkW'(NumWrTrk / NumPorts);
    cfg.qos.rd_trk_cap = TrkW'(NumRdTrk / NumPorts);
    cfg.qos.wr_slot_cap = WrSlotW'(NumWrSlot / NumPorts);
    cfg.qos.rd_slot_cap = (RdSlotW + 1)'(NumRdSlot / NumPorts);
    cfg.win[0].en = 1'b1;
    cfg.win[0].size_log2 = 6'(AddrW);
    return cfg;
  endfunction

  localparam ckb_port_cfg_t PortCfgReset = port_cfg_reset();

  localparam int unsigned RegAddrW = 12;
  localparam int unsigned PortIdxW = 2;
  localparam ckb_glb_cfg_t GlbCfgReset = '{
      retry_max: RetryMaxReset,
      flush_limit: FlushLimitReset,
      timeout_limit: TimeoutReset,
      tick_div: TickDivReset
  };

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_STATE,
    SEL_CMD,
    SEL_RETRY_MAX,
    SEL_FLUSH_LIMIT,
    SEL_TIMEOUT,
    SEL_TICK_DIV,
    SEL_FAULT_STATUS,
    SEL_FAULT_PROMOTE,
    SEL_FAULT_IRQ_EN,
    SEL_FAULT_FIRST,
    SEL_INJ_CTRL,
    SEL_DOM_FAILED_LO,
    SEL_DOM_FAILED_HI,
    SEL_PORT
  } reg_sel_e;

  typedef enum logic [2:0] {
    FIELD_DMODE,
    FIELD_QOS,
    FIELD_WIN_BASE,
    FIELD_WIN_TARGET,
    FIELD_WIN_CFG
  } port_field_e;

  // FIELD PACKING
  function automatic logic [31:0] strobe_merge(
      input logic [31:0] old_word, input logic [31:0] new_word, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  function automatic logic [31:0] qos_word(input ckb_qos_t qos);
    return {
      1'b0, qos.rd_slot_cap, 1'b0, qos.wr_slot_cap, qos.rd_trk_cap, qos.wr_trk_cap, qos.weight
    };
  endfunction

  function automatic logic [31:0] field_word(input ckb_port_cfg_t cfg, input port_field_e field,
                                             input logic [PortIdxW-1:0] win);
    logic [31:0] word;
    word = '0;
    unique case (field)
      FIELD_DMODE: word[1:0] = cfg.dmode;
      FIELD_QOS: word = qos_word(cfg.qos);
      FIELD_WIN_BASE: word[WinBaseW-1:0] = cfg.win[win].base;
      FIELD_WIN_TARGET: word[WinBaseW-1:0] = cfg.win[win].target;
      FIELD_WIN_CFG: begin
        word[0] = cfg.win[win].en;
        word[13:8] = cfg.win[win].size_log2;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // DECODE
  logic        [RegAddrW-1:0] offset;
  logic                       upper_zero;
  reg_sel_e                   sel_d;
  logic                       sel_active_d;
  logic        [PortIdxW-1:0] sel_port_d;
  port_field_e                sel_field_d;
  logic        [PortIdxW-1:0] sel_win_d;
  logic                       sel_port_ok;
  logic                       read_only_d;
  logic                       read_err_d;
  logic                       write_err_d;

  // The decode is taken in the setup phase and the access phase muxes live values, so a
  // read sees the effect of a command written by the transfer just before it.
  reg_sel_e                   sel_q;
  logic                       sel_active_q;
  logic        [PortIdxW-1:0] sel_port_q;
  port_field_e                sel_field_q;
  logic        [PortIdxW-1:0] sel_win_q;
  logic                       write_err_q;

  assign offset = paddr_i[RegAddrW-1:0];

  if (ApbAddrW > RegAddrW) begin : gen_upper
    assign upper_zero = ~|paddr_i[ApbAddrW-1:RegAddrW];
  end else begin : gen_no_upper
    assign upper_zero = 1'b1;
  end

  always_comb begin
    sel_d = SEL_NONE;
    sel_active_d = 1'b0;
    sel_port_d = offset[7:6];
    sel_field_d = FIELD_DMODE;
    sel_win_d = '0;
    sel_port_ok = 1'b0;

    // Global registers
    unique case (offset)
      RegId: sel_d = SEL_ID;
      RegState: sel_d = SEL_STATE;
      RegCmd: sel_d = SEL_CMD;
      RegRetryMax: sel_d = SEL_RETRY_MAX;
      RegFlushLimit: sel_d = SEL_FLUSH_LIMIT;
      RegTimeout: sel_d = SEL_TIMEOUT;
      RegTickDiv: sel_d = SEL_TICK_DIV;
      RegFaultStatus: sel_d = SEL_FAULT_STATUS;
      RegFaultPromote: sel_d = SEL_FAULT_PROMOTE;
      RegFaultIrqEn: sel_d = SEL_FAULT_IRQ_EN;
      RegFaultFirst: sel_d = SEL_FAULT_FIRST;
      RegInjCtrl: sel_d = SEL_INJ_CTRL;
      RegDomFailedLo: sel_d = SEL_DOM_FAILED_LO;
      RegDomFailedHi: sel_d = SEL_DOM_FAILED_HI;
      default: sel_d = SEL_NONE;
    endcase

    // Per-port blocks
    if ((offset[11:8] == RegShadowBase[11:8]) || (offset[11:8] == RegActiveBase[11:8])) begin
      sel_active_d = (offset[11:8] == RegActiveBase[11:8]);
      if (offset[5:0] == RegPortDmode[5:0]) begin
        sel_field_d = FIELD_DMODE;
        sel_port_ok = 1'b1;
      end
      if (offset[5:0] == RegPortQos[5:0]) begin
        sel_field_d = FIELD_QOS;
        sel_port_ok = 1'b1;
      end
      for (int unsigned w = 0; w < NumWin; w++) begin
        if (offset[5:0] == 6'(RegPortWinBase + w * RegWinStride)) begin
          sel_field_d = FIELD_WIN_BASE;
          sel_win_d   = PortIdxW'(w);
          sel_port_ok = 1'b1;
        end
        if (offset[5:0] == 6'(RegPortWinTarget + w * RegWinStride)) begin
          sel_field_d = FIELD_WIN_TARGET;
          sel_win_d   = PortIdxW'(w);
          sel_port_ok = 1'b1;
        end
        if (offset[5:0] == 6'(RegPortWinCfg + w * RegWinStride)) begin
          sel_field_d = FIELD_WIN_CFG;
          sel_win_d   = PortIdxW'(w);
          sel_port_ok = 1'b1;
        end
      end
      if (sel_port_ok && (32'(sel_port_d) < NumPorts)) begin
        sel_d = SEL_PORT;
      end
    end

    if (!upper_zero) begin
      sel_d = SEL_NONE;
    end
  end

  assign read_only_d = (sel_d == SEL_ID) || (sel_d == SEL_STATE) || (sel_d == SEL_FAULT_FIRST) ||
                     ((sel_d == SEL_PORT) && sel_active_d);
  assign read_err_d = (sel_d == SEL_NONE);
  assign write_err_d = (sel_d == SEL_NONE) || read_only_d;

  // REGISTERS
  ckb_port_cfg_t [NumPorts-1:0] shadow_d, shadow_q;
  logic [NumPorts-1:0] written_d, written_q;
  ckb_glb_cfg_t glb_d, glb_q;
  logic [NumFaultCodes-1:0] promote_d, promote_q;
  logic [NumFaultCodes-1:0] irq_en_d, irq_en_q;
  ckb_inj_point_e inj_point_d, inj_point_q;
  logic [8:0] inj_bit_d, inj_bit_q;
  logic apply_d, apply_q;
  logic flush_d, flush_q;
  logic resume_d, resume_q;
  logic inj_arm_d, inj_arm_q;
  logic [NumFaultCodes-1:0] fault_clr_d;
  logic [NumDom-1:0] dom_fail_clr_d, dom_fail_clr_q;
  logic pready_q;
  logic pslverr_d, pslverr_q;

  // READ MUX
  logic [31:0] shadow_word;
  logic [31:0] active_word;
  logic [31:0] inj_word;
  logic [31:0] read_word;

  always_comb begin
    shadow_word = '0;
    active_word = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (sel_port_q == PortIdxW'(p)) begin
        shadow_word = field_word(shadow_q[p], sel_field_q, sel_win_q);
        active_word = field_word(active_cfg_i[p], sel_field_q, sel_win_q);
      end
    end
  end

  assign inj_word = {15'd0, inj_bit_q, 4'd0, inj_point_q};

  always_comb begin
    read_word = '0;
    unique case (sel_q)
      SEL_ID: read_word = {IdMagic, 8'(NumPorts), IdVersion};
      SEL_STATE: begin
        read_word[1:0] = state_i;
        read_word[2]   = link_up_i;
        read_word[3]   = forced_end_i;
        read_word[6:4] = apply_status_i;
        read_word[7]   = inj_armed_i;
      end
      SEL_RETRY_MAX: read_word[3:0] = glb_q.retry_max;
      SEL_FLUSH_LIMIT: read_word[15:0] = glb_q.flush_limit;
      SEL_TIMEOUT: read_word[7:0] = glb_q.timeout_limit;
      SEL_TICK_DIV: read_word[15:0] = glb_q.tick_div;
      SEL_FAULT_STATUS: read_word = fault_status_i;
      SEL_FAULT_PROMOTE: read_word = promote_q;
      SEL_FAULT_IRQ_EN: read_word = irq_en_q;
      SEL_FAULT_FIRST: begin
        read_word[FaultCodeW-1:0] = fault_first_i.code;
        read_word[15:8] = fault_first_i.index;
        read_word[31] = fault_first_i.valid;
      end
      SEL_INJ_CTRL: read_word = {inj_armed_i, inj_word[30:0]};
      SEL_DOM_FAILED_LO: read_word = dom_failed_i[31:0];
      SEL_DOM_FAILED_HI: read_word = dom_failed_i[63:32];
      SEL_PORT: read_word = sel_active_q ? active_word : shadow_word;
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
  // Merge with the written register only, to keep status inputs and the active
  // configuration off the write path.
  logic [31:0] write_old;

  always_comb begin
    unique case (sel_q)
      SEL_RETRY_MAX: write_old = 32'(glb_q.retry_max);
      SEL_FLUSH_LIMIT: write_old = 32'(glb_q.flush_limit);
      SEL_TIMEOUT: write_old = 32'(glb_q.timeout_limit);
      SEL_TICK_DIV: write_old = 32'(glb_q.tick_div);
      SEL_FAULT_PROMOTE: write_old = promote_q;
      SEL_FAULT_IRQ_EN: write_old = irq_en_q;
      SEL_INJ_CTRL: write_old = inj_word;
      SEL_PORT: write_old = shadow_word;
      default: write_old = '0;
    endcase
  end

  always_comb begin
    logic [31:0] merged;
    ckb_port_cfg_t cfg;

    shadow_d = shadow_q;
    written_d = written_q & ~shadow_taken_i;
    glb_d = glb_q;
    promote_d = promote_q;
    irq_en_d = irq_en_q;
    inj_point_d = inj_point_q;
    inj_bit_d = inj_bit_q;
    apply_d = 1'b0;
    flush_d = 1'b0;
    resume_d = 1'b0;
    inj_arm_d = 1'b0;
    fault_clr_d = '0;
    dom_fail_clr_d = '0;
    merged = strobe_merge(write_old, pwdata_i, pstrb_i);
    cfg = shadow_q[0];

    if (write_commit) begin
      unique case (sel_q)
        SEL_CMD: begin
          apply_d  = pstrb_i[0] && pwdata_i[0];
          flush_d  = pstrb_i[0] && pwdata_i[1];
          resume_d = pstrb_i[0] && pwdata_i[2];
        end
        SEL_RETRY_MAX: glb_d.retry_max = merged[3:0];
        SEL_FLUSH_LIMIT: glb_d.flush_limit = merged[15:0];
        SEL_TIMEOUT: glb_d.timeout_limit = merged[7:0];
        SEL_TICK_DIV: glb_d.tick_div = merged[15:0];
        SEL_FAULT_STATUS: fault_clr_d = pwdata_i & wmask;
        SEL_FAULT_PROMOTE: promote_d = merged;
        SEL_FAULT_IRQ_EN: irq_en_d = merged;
        SEL_INJ_CTRL: begin
          inj_point_d = ckb_inj_point_e'(merged[3:0]);
          inj_bit_d   = merged[16:8];
          inj_arm_d   = pstrb_i[3] && pwdata_i[31];
        end
        SEL_DOM_FAILED_LO: dom_fail_clr_d[31:0] = pwdata_i & wmask;
        SEL_DOM_FAILED_HI: dom_fail_clr_d[63:32] = pwdata_i & wmask;
        SEL_PORT: begin
          for (int unsigned p = 0; p < NumPorts; p++) begin
            if (sel_port_q == PortIdxW'(p)) begin
              cfg = shadow_q[p];
              unique case (sel_field_q)
                // Reserved mode 3 is never stored
                FIELD_DMODE: begin
                  if (merged[1:0] != 2'd3) begin
                    cfg.dmode = ckb_dmode_e'(merged[1:0]);
                  end
                end
                FIELD_QOS: begin
                  cfg.qos.weight = merged[3:0];
                  cfg.qos.wr_trk_cap = merged[9:4];
                  cfg.qos.rd_trk_cap = merged[15:10];
                  cfg.qos.wr_slot_cap = merged[22:16];
                  cfg.qos.rd_slot_cap = merged[30:24];
                end
                FIELD_WIN_BASE: cfg.win[sel_win_q].base = merged[WinBaseW-1:0];
                FIELD_WIN_TARGET: cfg.win[sel_win_q].target = merged[WinBaseW-1:0];
                FIELD_WIN_CFG: begin
                  cfg.win[sel_win_q].en = merged[0];
                  cfg.win[sel_win_q].size_log2 = merged[13:8];
                end
                default: cfg = shadow_q[p];
              endcase
              shadow_d[p]  = cfg;
              written_d[p] = 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= {NumPorts{PortCfgReset}};
      written_q <= '0;
      glb_q <= GlbCfgReset;
      promote_q <= '0;
      irq_en_q <= '1;
      inj_point_q <= INJ_AW;
      inj_bit_q <= '0;
      apply_q <= 1'b0;
      flush_q <= 1'b0;
      resume_q <= 1'b0;
      inj_arm_q <= 1'b0;
      dom_fail_clr_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      sel_q <= SEL_NONE;
      sel_active_q <= 1'b0;
      sel_port_q <= '0;
      sel_field_q <= FIELD_DMODE;
      sel_win_q <= '0;
      write_err_q <= 1'b1;
    end else begin
      shadow_q <= shadow_d;
      written_q <= written_d;
      glb_q <= glb_d;
      promote_q <= promote_d;
      irq_en_q <= irq_en_d;
      inj_point_q <= inj_point_d;
      inj_bit_q <= inj_bit_d;
      apply_q <= apply_d;
      flush_q <= flush_d;
      resume_q <= resume_d;
      inj_arm_q <= inj_arm_d;
      dom_fail_clr_q <= dom_fail_clr_d;
      pready_q <= 1'b1;
      pslverr_q <= pslverr_d;
      if (psel_i) begin
        sel_q <= sel_d;
        sel_active_q <= sel_active_d;
        sel_port_q <= sel_port_d;
        sel_field_q <= sel_field_d;
        sel_win_q <= sel_win_d;
        write_err_q <= write_err_d;
      end
    end
  end

  // OUTPUTS
  assign pready_o = pready_q;
  assign prdata_o = read_word;
  assign pslverr_o = pslverr_q;
  assign shadow_cfg_o = shadow_q;
  assign shadow_written_o = written_q;
  assign glb_cfg_o = glb_q;
  assign apply_o = apply_q;
  assign flush_o = flush_q;
  assign resume_o = resume_q;
  assign dom_fail_clr_o = dom_fail_clr_q;
  // The clear is passed on in its access phase, so the safety unit applies it at the edge that
  // ends the phase, together with any fault of that cycle.
  assign fault_clr_o = fault_clr_d;
  assign fault_promote_o = promote_q;
  assign fault_irq_en_o = irq_en_q;
  assign inj_arm_o = inj_arm_q;
  assign inj_point_o = inj_point_q;
  assign inj_bit_o = inj_bit_q;

  // Privilege attributes are not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // ASSERTIONS
  `CKB_ASSUME(apb_enable_needs_select, penable_i |-> psel_i)
  `CKB_ASSUME(apb_setup_before_access, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `CKB_ASSUME(apb_address_stable, (psel_i && !penable_i) |=> $stable(paddr_i))
  `CKB_ASSERT(cmd_single_cycle,
              (apply_q || flush_q || resume_q) |=> !(apply_q || flush_q || resume_q))
  `CKB_ASSERT(inj_arm_single_cycle, inj_arm_q |=> !inj_arm_q)
  `CKB_ASSUME(taken_only_when_written, !(|(shadow_taken_i & ~written_q)))
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `CKB_ASSERT(dmode_never_reserved, shadow_q[p].dmode != 2'd3)
  end
  `CKB_ASSERT_KNOWN(pready_known, pready_o)
  `CKB_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `CKB_ASSERT_KNOWN(command_known, {apply_o, flush_o, resume_o, inj_arm_o})

endmodule
