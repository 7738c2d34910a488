// Home node safety unit: fault log and outputs, link containment, timeout tick and injection arm.
module ckb_hn_safety
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_regs_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // FAULTS
    input ckb_hn_fault_t [NumAgents-1:0] port_fault_i,
    input ckb_hn_fault_t                 arb_fault_i,
    input ckb_hn_fault_t                 trk_fault_i,
    input ckb_hn_fault_t                 sf_fault_i,
    input ckb_hn_fault_t                 mem_fault_i,
    input ckb_hn_fault_t                 lock_fault_i,

    // CONTAINMENT
    input  logic [NumAgents-1:0] down_i,      // link-down work in progress
    input  logic [NumAgents-1:0] offline_i,   // AGENT_OFFLINE
    output logic [NumAgents-1:0] take_down_o,

    // PRESCALER
    input  ckb_hn_cfg_t cfg_i,
    output logic        tick_o,

    // INJECTION
    output ckb_hn_inj_t                 inj_o,
    input  logic        [NumAgents-1:0] port_inj_fire_i,
    input  logic                        sf_inj_fire_i,
    input  logic                        mem_inj_fire_i,

    // FAULT PINS
    output logic                    fault_irq_o,
    output logic                    fault_fatal_o,
    output logic                    fault_event_o,
    output logic [HnFaultCodeW-1:0] fault_code_o,

    // REGISTERS
    input  ckb_hn_log_ctl_t  log_ctl_i,
    output ckb_hn_log_stat_t log_stat_o
);

  localparam int unsigned NumSrc = NumAgents + HnNumUnitSrc;
  localparam int unsigned SrcArb = NumAgents;
  localparam int unsigned SrcTrk = NumAgents + 1;
  localparam int unsigned SrcSf = NumAgents + 2;
  localparam int unsigned SrcMem = NumAgents + 3;
  localparam int unsigned SrcLock = NumAgents + 4;
  localparam int unsigned PendCntW = $clog2(HnFaultPendDepth + 1);

  // Lowest set bit as one-hot, with the lower-bit OR built as a prefix tree
  function automatic logic [NumSrc-1:0] lowest_onehot(input logic [NumSrc-1:0] request);
    logic [NumSrc-1:0] below;
    below = request << 1;
    for (int unsigned span = 1; span < NumSrc; span = span * 2) begin
      below = below | (below << span);
    end
    return request & ~below;
  endfunction

  // INPUT REGISTER
  ckb_hn_fault_t [NumSrc-1:0] fault_in;
  ckb_hn_fault_t [NumSrc-1:0] fault_q;

  always_comb begin
    fault_in = '0;
    fault_in[NumAgents-1:0] = port_fault_i;
    fault_in[SrcArb] = arb_fault_i;
    fault_in[SrcTrk] = trk_fault_i;
    fault_in[SrcSf] = sf_fault_i;
    fault_in[SrcMem] = mem_fault_i;
    fault_in[SrcLock] = lock_fault_i;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (fault_in[s].code == HFC_NONE) begin
        fault_in[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= fault_in;
    end
  end

  // STATUS
  // A report also carries the codes of the faults its unit dropped, and they set their bits too.
  logic [HnNumFaultCodes-1:0] set_mask;
  logic [HnNumFaultCodes-1:0] kept;
  logic [HnNumFaultCodes-1:0] status_q, status_d;
  logic [NumSrc-1:0] unit_lost;

  always_comb begin
    set_mask = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (fault_q[s].valid) begin
        set_mask[fault_q[s].code] = 1'b1;
        set_mask = set_mask | fault_q[s].seen;
      end
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : g_unit_lost
    assign unit_lost[s] = fault_q[s].valid && fault_q[s].lost;
  end

  assign kept = status_q & ~log_ctl_i.status_clr;
  assign status_d = kept | set_mask;

  // PENDING EVENTS
  // A source's fault leaves at once when its queue is empty and it wins the pick, and waits in
  // the queue otherwise. A fault that finds the queue full still sets its status bit.
  logic [NumSrc-1:0] pend_valid;
  logic [NumSrc-1:0] pend_ready;
  logic [NumSrc-1:0] push_valid;
  logic [NumSrc-1:0] pop;
  logic [NumSrc-1:0] lost;
  ckb_hn_fault_rec_t [NumSrc-1:0] pend_head;
  ckb_hn_fault_rec_t [NumSrc-1:0] fresh;
  ckb_hn_fault_rec_t [NumSrc-1:0] head;
  logic [NumSrc-1:0] head_valid;
  logic [NumSrc-1:0] pick;
  ckb_hn_fault_rec_t winner;
  logic any_lost;

  for (genvar s = 0; s < NumSrc; s++) begin : g_pend
    logic [PendCntW-1:0] unused_count;

    assign fresh[s].code = fault_q[s].code;
    assign fresh[s].index = fault_q[s].index;
    assign head_valid[s] = pend_valid[s] || fault_q[s].valid;
    assign head[s] = pend_valid[s] ? pend_head[s] : fresh[s];
    assign pop[s] = pick[s] && pend_valid[s];
    assign push_valid[s] = fault_q[s].valid && !(pick[s] && !pend_valid[s]);
    assign lost[s] = push_valid[s] && !pend_ready[s];

    ckb_fifo #(
        .Width($bits(ckb_hn_fault_rec_t)),
        .Depth(HnFaultPendDepth)
    ) u_pend (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(push_valid[s]),
        .push_ready_o(pend_ready[s]),
        .push_data_i (fresh[s]),
        .pop_valid_o (pend_valid[s]),
        .pop_ready_i (pop[s]),
        .pop_data_o  (pend_head[s]),
        .count_o     (unused_count)
    );
  end

  assign pick = lowest_onehot(head_valid);
  assign any_lost = (lost != '0) || (unit_lost != '0);

  always_comb begin
    winner = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      winner = winner | (head[s] & {$bits(ckb_hn_fault_rec_t) {pick[s]}});
    end
  end

  // FIRST FAULT
  // The record takes the lowest-numbered source among the faults of the cycle, not the event
  // that leaves, so a fault waiting in a queue never displaces a newer first fault.
  logic [NumSrc-1:0] first_pick;
  ckb_hn_fault_t first_cand;
  ckb_hn_fault_t first_q, first_d;
  logic first_lost_q, first_lost_d;
  logic [NumSrc-1:0] fresh_valid;

  for (genvar s = 0; s < NumSrc; s++) begin : g_fresh_valid
    assign fresh_valid[s] = fault_q[s].valid;
  end

  assign first_pick = lowest_onehot(fresh_valid);

  always_comb begin
    first_cand = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      first_cand = first_cand | (fault_q[s] & {$bits(ckb_hn_fault_t) {first_pick[s]}});
    end
    first_cand.lost = 1'b0;
    first_cand.seen = '0;
  end

  always_comb begin
    first_d = first_q;
    first_lost_d = first_lost_q || any_lost;
    if (status_d == '0) begin
      first_d = '0;
      first_lost_d = 1'b0;
    end else if (kept == '0) begin
      first_d = first_cand;
      first_lost_d = any_lost;
    end else if (!first_q.valid) begin
      first_d = first_cand;
    end
  end

  // FAULT OUTPUTS
  // The outputs take a new fault in the cycle its status bit is set, but a clear a cycle after the
  // status, so they follow every register write 2 cycles after its access phase.
  logic event_q;
  logic [HnFaultCodeW-1:0] code_q;
  logic fatal_q;
  logic irq_q;
  logic [HnNumFaultCodes-1:0] pin_status;

  assign pin_status = status_q | set_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      first_q <= '0;
      first_lost_q <= 1'b0;
      event_q <= 1'b0;
      code_q <= '0;
      fatal_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_d;
      first_q <= first_d;
      first_lost_q <= first_lost_d;
      event_q <= (head_valid != '0);
      code_q <= winner.code;
      fatal_q <= (pin_status & (HnFatalDefault | log_ctl_i.promote)) != '0;
      irq_q <= (pin_status & log_ctl_i.irq_en) != '0;
    end
  end

  assign fault_event_o = event_q;
  assign fault_code_o  = code_q;
  assign fault_fatal_o = fatal_q;
  assign fault_irq_o   = irq_q;

  // CONTAINMENT
  // A port's fault names its own agent. Any other unit names the agent in the index.
  logic [NumAgents-1:0] contain;
  logic stop_now;
  logic stop_q;
  logic [NumAgents-1:0] take_down_q, take_down_d;

  always_comb begin
    contain  = '0;
    stop_now = 1'b0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (fault_q[a].valid && HnPortContainCodes[fault_q[a].code]) begin
        contain[a] = 1'b1;
      end
    end
    for (int unsigned s = NumAgents; s < NumSrc; s++) begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (fault_q[s].valid && HnContainCodes[fault_q[s].code] &&
            (fault_q[s].index == HnFaultIndexW'(a))) begin
          contain[a] = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (fault_q[s].valid && (HnStopCodes[fault_q[s].code] ||
                               ((fault_q[s].seen & HnStopCodes) != '0))) begin
        stop_now = 1'b1;
      end
    end
  end

  // Each drop is held until the port shows the link-down work, so the link can come up again.
  assign take_down_d = (take_down_q & ~down_i) | contain | offline_i |
                       {NumAgents{stop_q || stop_now}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
      take_down_q <= '0;
    end else begin
      stop_q <= stop_q || stop_now;
      take_down_q <= take_down_d;
    end
  end

  assign take_down_o = take_down_q;

  // PRESCALER
  logic [15:0] tick_cnt_q, tick_cnt_d;
  logic tick_q;
  logic tick_now;

  assign tick_now   = (tick_cnt_q <= 16'd1);
  assign tick_cnt_d = tick_now ? cfg_i.tick_div : tick_cnt_q - 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q <= HnTickDivReset;
      tick_q <= 1'b0;
    end else begin
      tick_cnt_q <= tick_cnt_d;
      tick_q <= tick_now;
    end
  end

  assign tick_o = tick_q;

  // Only the tick divider is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.range_base, cfg_i.range_limit, cfg_i.lock_base, cfg_i.lock_limit,
                        cfg_i.snp_timeout, cfg_i.mem_timeout};
  /* verilator lint_on UNUSEDSIGNAL */

  // INJECTION
  // A new arm waits one cycle with the injection shown disarmed, so every unit sees the arm fall
  // between two arms and clears its own fired mark. A unit may report its fire a cycle after the
  // flip. Such a late fire of the old arm then lands in that gap and cannot disarm the new one.
  ckb_hn_inj_t inj_q, inj_d;
  ckb_hn_inj_t arm_q, arm_d;  // arm waiting out the gap
  logic [NumAgents+1:0] fires;
  logic fire;

  assign fires = {mem_inj_fire_i, sf_inj_fire_i, port_inj_fire_i};
  assign fire  = (fires != '0);

  always_comb begin
    inj_d = inj_q;
    arm_d = arm_q;
    arm_d.armed = 1'b0;
    if (fire) begin
      inj_d.armed = 1'b0;
    end
    if (arm_q.armed) begin
      inj_d = arm_q;
    end
    if (log_ctl_i.inj_arm.armed) begin
      inj_d.armed = 1'b0;
      arm_d = log_ctl_i.inj_arm;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_q <= '{armed: 1'b0, point: HINJ_REQ, agent: '0, bit_idx: '0};
      arm_q <= '{armed: 1'b0, point: HINJ_REQ, agent: '0, bit_idx: '0};
    end else begin
      inj_q <= inj_d;
      arm_q <= arm_d;
    end
  end

  assign inj_o = inj_q;

  // REGISTER VIEW
  assign log_stat_o.status = status_q;
  assign log_stat_o.first = first_q;
  assign log_stat_o.first_lost = first_lost_q;
  assign log_stat_o.inj_armed = inj_q.armed || arm_q.armed;
  assign log_stat_o.mem_stop = stop_q;

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_first_valid, first_q.valid == (status_q != '0))
  `CKB_ASSERT(a_lost_needs_status, first_lost_q |-> (status_q != '0))
  `CKB_ASSERT(a_pick_onehot, $onehot0(pick))
  `CKB_ASSERT(a_pick_lowest, (head_valid != '0) |-> (pick == (head_valid & ~(head_valid - 1'b1))))
  `CKB_ASSERT(a_stop_sticky, stop_q |=> stop_q)
  `CKB_ASSERT(a_stop_all_down, stop_q |-> (take_down_q == '1))
  `CKB_ASSERT(a_fire_armed, fire |-> (inj_q.armed || $past(inj_q.armed)))
  `CKB_ASSERT(a_fire_single, $onehot0(fires))
  `CKB_ASSERT(a_arm_gap, log_ctl_i.inj_arm.armed |=> !inj_q.armed)
  `CKB_ASSERT(a_arm_kept, log_ctl_i.inj_arm.armed |-> ##2 inj_q.armed)
  `CKB_ASSERT(a_fire_disarms, (fire && !log_ctl_i.inj_arm.armed && !arm_q.armed) |=> !inj_q.armed)
  for (genvar s = 0; s < NumSrc; s++) begin : g_src_checks
    `CKB_ASSERT(a_fault_sets_status, fault_q[s].valid |=> status_q[$past(fault_q[s].code)])
    `CKB_ASSERT(
        a_seen_sets_status,
        fault_q[s].valid |=> ((status_q & $past(fault_q[s].seen)) == $past(fault_q[s].seen)))
    `CKB_ASSERT(a_lost_sets_first, (fault_q[s].valid && fault_q[s].lost) |=> first_lost_q)
    `CKB_ASSERT_KNOWN(a_fault_known, fault_in[s].valid)
  end
  for (genvar a = 0; a < NumAgents; a++) begin : g_agent_checks
    `CKB_ASSERT(a_offline_down, offline_i[a] |=> take_down_q[a])
    `CKB_ASSERT(a_drop_held, (take_down_q[a] && !down_i[a]) |=> take_down_q[a])
    `CKB_ASSERT(a_contain_down, contain[a] |=> take_down_q[a])
  end
  `CKB_ASSERT_KNOWN(a_outputs_known, {fault_irq_o, fault_fatal_o, fault_event_o, take_down_o,
                                      tick_o, inj_q.armed})

  `CKB_COVER(c_faults_together, $countones(fresh_valid) > 1)
  `CKB_COVER(c_fault_waits, (pend_valid != '0))
  `CKB_COVER(c_event_lost, (lost != '0))
  `CKB_COVER(c_unit_lost, (unit_lost != '0))
  `CKB_COVER(c_unit_contains, (contain != '0) && (fault_q[NumAgents-1:0] == '0))
  `CKB_COVER(c_fire_meets_arm, fire && log_ctl_i.inj_arm.armed)
  `CKB_COVER(c_late_fire_in_gap, fire && arm_q.armed)
  `CKB_COVER(c_mem_stop, stop_now && !stop_q)
  // verilator lint_on SYNCASYNCNET

endmodule
