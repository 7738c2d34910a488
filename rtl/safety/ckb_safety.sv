// Safety unit: fault collection and log, fault outputs, timeout prescaler, ordering watchdog, injection.
module ckb_safety
  import ckb_pkg::*;
#(
    parameter int unsigned NumSrc = 16,
    parameter int unsigned NumInj = 8,
    parameter logic [NumInj-1:0] InjLate = '0  // fires reported a cycle after the transfer
) (
    input logic clk_i,
    input logic rst_ni,

    input ckb_fault_t     [NumSrc-1:0] fault_i,
    input ckb_obs_t                    obs_wrline_i,
    input ckb_obs_t                    obs_wack_i,
    input ckb_obs_t                    obs_b_i,
    input ckb_merge_obs_t              obs_merge_i,

    // REGISTERS
    input  ckb_glb_cfg_t                       glb_cfg_i,
    input  logic           [NumFaultCodes-1:0] status_clr_i,  // write one to clear
    input  logic           [NumFaultCodes-1:0] promote_i,     // logged classes made fatal
    input  logic           [NumFaultCodes-1:0] irq_en_i,
    input  logic                               inj_arm_i,
    input  ckb_inj_point_e                     inj_point_i,
    input  logic           [              8:0] inj_bit_i,
    output logic           [NumFaultCodes-1:0] status_o,
    output ckb_fault_t                         first_o,
    output logic                               inj_armed_o,

    // INJECTION
    output ckb_inj_t              inj_o,
    input  logic     [NumInj-1:0] inj_fire_i,

    // CONTROL
    output logic tick_o,
    output logic fatal_o,      // level until cleared
    output logic forced_end_o, // sticky until reset

    // FAULT PINS
    output logic                  fault_irq_o,
    output logic                  fault_fatal_o,
    output logic                  fault_event_o,
    output logic [FaultCodeW-1:0] fault_code_o
);


  localparam int unsigned NumAll = NumSrc + 2;  // units, then watchdog and forced timeout
  localparam int unsigned SrcWdog = NumSrc;
  localparam int unsigned SrcTmo = NumSrc + 1;

  ckb_fault_t [NumAll-1:0] events;
  ckb_fault_t              wdog_fault;
  logic                    wdog_fault_ack;
  ckb_fault_t tmo_fault_q, tmo_fault_d;

  // INJECTION
  ckb_inj_t inj_q, inj_d;
  ckb_inj_t inj_cur;
  logic wdog_fire;
  logic tmo_fire;
  logic fire_now;
  logic fire_late;

  // An arm request is passed on in its own cycle, so a flip armed by a register write acts on a
  // transfer in the cycle after the write. A fire reported in that cycle by a unit that reports a
  // cycle late belongs to the previous arm, so it must not disarm the new one.
  always_comb begin
    inj_cur = inj_q;
    if (inj_arm_i) begin
      inj_cur.armed   = 1'b1;
      inj_cur.point   = inj_point_i;
      inj_cur.bit_idx = inj_bit_i;
    end
  end

  assign tmo_fire  = inj_cur.armed && (inj_cur.point == INJ_TMO) && tick_o;
  assign fire_now  = ((inj_fire_i & ~InjLate) != '0) || wdog_fire || tmo_fire;
  assign fire_late = (inj_fire_i & InjLate) != '0;

  always_comb begin
    inj_d = inj_cur;
    if (fire_now || (fire_late && !inj_arm_i)) begin
      inj_d.armed = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_q <= '{armed: 1'b0, point: INJ_AW, bit_idx: '0};
    end else begin
      inj_q <= inj_d;
    end
  end

  assign inj_o       = inj_cur;
  assign inj_armed_o = inj_cur.armed;

  // PRESCALER
  // Only the tick divider of the global configuration is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{glb_cfg_i.retry_max, glb_cfg_i.flush_limit, glb_cfg_i.timeout_limit};
  /* verilator lint_on UNUSEDSIGNAL */

  logic [15:0] tick_cnt_q, tick_cnt_d;
  logic tick_q;
  logic tick_now;

  assign tick_now = (tick_cnt_q <= 16'd1);

  always_comb begin
    tick_cnt_d = tick_now ? glb_cfg_i.tick_div : tick_cnt_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q <= TickDivReset;
      tick_q     <= 1'b0;
    end else begin
      tick_cnt_q <= tick_cnt_d;
      tick_q     <= tick_now;
    end
  end

  assign tick_o = tick_q;

  // FORCED TIMEOUT
  // The forced timeout is reported on a prescaler tick, with the injected bit index as tracker.
  always_comb begin
    tmo_fault_d = '0;
    if (tmo_fire) begin
      tmo_fault_d.valid = 1'b1;
      tmo_fault_d.code  = FC_TO_GRANT;
      tmo_fault_d.index = inj_cur.bit_idx[7:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_fault_q <= '0;
    end else begin
      tmo_fault_q <= tmo_fault_d;
    end
  end

  // WATCHDOG
  ckb_safety_wdog u_wdog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .obs_wrline_i(obs_wrline_i),
      .obs_wack_i  (obs_wack_i),
      .obs_b_i     (obs_b_i),
      .obs_merge_i (obs_merge_i),
      .inj_en_i    (inj_cur.armed && (inj_cur.point == INJ_WDOG)),
      .inj_bit_i   (inj_cur.bit_idx[2:0]),
      .inj_fire_o  (wdog_fire),
      .fault_o     (wdog_fault),
      .fault_ack_o (wdog_fault_ack)
  );

  // FAULT COLLECTION
  logic [NumFaultCodes-1:0] set_mask;
  logic [NumFaultCodes-1:0] status_q, status_d;
  logic       [NumFaultCodes-1:0] kept;
  ckb_fault_t                     winner;
  ckb_fault_t first_q, first_d;
  logic                     event_q;
  logic [   FaultCodeW-1:0] code_q;
  logic                     fatal_q;
  logic                     irq_q;
  logic                     forced_end_q;

  // After a forced end, write-acks may have been lost with the link or a dropped header, and
  // their bursts end without them. The write-ack and B checks are then no longer reported.
  // The write-line order is still checked.
  logic [NumFaultCodes-1:0] unit_mask;
  logic                     forced_now;

  always_comb begin
    unit_mask = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (fault_i[i].valid) begin
        unit_mask[fault_i[i].code] = 1'b1;
      end
    end
  end

  assign forced_now = (unit_mask & ForcedEndCodes) != '0;

  always_comb begin
    events = '0;
    events[NumSrc-1:0] = fault_i;
    events[SrcWdog] = wdog_fault;
    if (wdog_fault_ack && (forced_end_q || forced_now)) begin
      events[SrcWdog].valid = 1'b0;
    end
    events[SrcTmo] = tmo_fault_q;
  end

  // Every source sets its status bit, and the lowest source index wins the event.
  always_comb begin
    set_mask = '0;
    winner   = '0;
    for (int i = NumAll - 1; i >= 0; i--) begin
      if (events[i].valid && (events[i].code != FC_NONE)) begin
        set_mask[events[i].code] = 1'b1;
        winner = events[i];
      end
    end
  end

  assign kept     = status_q & ~status_clr_i;
  assign status_d = kept | set_mask;

  always_comb begin
    first_d = first_q;
    if (status_d == '0) begin
      first_d = '0;
    end else if ((!first_q.valid || (kept == '0)) && winner.valid) begin
      first_d = winner;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      first_q      <= '0;
      event_q      <= 1'b0;
      code_q       <= '0;
      forced_end_q <= 1'b0;
    end else begin
      status_q     <= status_d;
      first_q      <= first_d;
      event_q      <= winner.valid;
      code_q       <= winner.code;
      forced_end_q <= forced_end_q || ((set_mask & ForcedEndCodes) != '0);
    end
  end

  // FAULT OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      irq_q   <= 1'b0;
    end else begin
      fatal_q <= (status_q & (FatalDefault | promote_i)) != '0;
      irq_q   <= (status_q & irq_en_i) != '0;
    end
  end

  assign status_o      = status_q;
  assign first_o       = first_q;
  assign fatal_o       = fatal_q;
  assign forced_end_o  = forced_end_q;
  assign fault_irq_o   = irq_q;
  assign fault_fatal_o = fatal_q;
  assign fault_event_o = event_q;
  assign fault_code_o  = code_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_first_valid, first_q.valid == (status_q != '0))
  `CKB_ASSERT(a_event_sets_status, event_q |-> status_q[code_q])
  `CKB_ASSERT(a_forced_end_sticky, forced_end_q |=> forced_end_q)
  `CKB_ASSERT(a_arm_kept, inj_arm_i && !fire_now |=> inj_q.armed)
  `CKB_ASSERT_KNOWN(a_outputs_known, {fault_irq_o, fault_fatal_o, fault_event_o, inj_q.armed})

endmodule
