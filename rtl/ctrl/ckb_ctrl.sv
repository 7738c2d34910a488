// Reconfiguration and safe-state controller.
module ckb_ctrl
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    // REGISTERS
    input  ckb_port_cfg_t [NumPorts-1:0]    shadow_cfg_i,
    input  logic       [     NumPorts-1:0]  shadow_written_i,
    output logic       [     NumPorts-1:0]  shadow_taken_o,
    input  ckb_glb_cfg_t                    glb_cfg_i,
    input  logic                            apply_i,
    input  logic                            flush_i,
    input  logic                            resume_i,
    output ckb_state_e                      state_o,
    output ckb_apply_e                      apply_status_o,

    // ACTIVE CONFIGURATION
    output ckb_port_cfg_t [NumPorts-1:0]    active_cfg_o,

    // PORTS AND ENGINES
    output logic       [     NumPorts-1:0]  accept_en_o,
    output logic                            safe_o,
    output logic                            flush_o,
    output logic                            flush_force_o,
    input  logic       [     NumPorts-1:0]  fe_idle_i,
    input  logic       [     NumPorts-1:0]  wr_port_idle_i,
    input  logic       [     NumPorts-1:0]  rd_port_idle_i,
    input  logic                            wr_flush_done_i,
    input  logic                            rd_flush_done_i,
    output logic                            link_en_o,
    input  logic                            link_up_i,

    // SAFETY
    input  logic                            fatal_i,
    input  logic                            forced_end_i,
    output ckb_fault_t                      fault_o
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

  // Idle and done flags are not trusted until this many cycles after acceptance stops,
  // because a burst taken in the last open cycle may not show in them yet.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = 3;
  localparam int unsigned LinkHoldCycles = 8;
  localparam int unsigned LinkHoldW = 4;
  localparam int unsigned FlushCountW = 16;

  typedef enum logic [1:0] {
    LINK_ON   = 2'd0,
    LINK_DROP = 2'd1,  // request withdrawn, waiting for the link to fall
    LINK_HOLD = 2'd2   // link down, held for a few cycles before the request returns
  } link_restart_e;

  // STATE
  ckb_state_e state_d, state_q;
  ckb_apply_e apply_d, apply_q;
  logic [NumPorts-1:0] pending_d, pending_q;
  logic [SettleW-1:0] settle_d, settle_q;
  logic [FlushCountW-1:0] flush_count_d, flush_count_q;
  logic force_d, force_q;
  logic forced_seen_d, forced_seen_q;
  logic restart_d, restart_q;
  logic forced_end_q;
  link_restart_e link_d, link_q;
  logic [LinkHoldW-1:0] link_count_d, link_count_q;
  ckb_port_cfg_t [NumPorts-1:0] active_d, active_q;
  ckb_fault_t fault_d, fault_q;
  logic [NumPorts-1:0] accept_en_d, accept_en_q;  // output copies of the state, for fan-out
  logic safe_d, safe_q;
  logic flush_d, flush_q;
  logic link_en_d, link_en_q;

  logic flush_start;
  logic ports_ready;
  logic copy;
  logic resume_ok;
  logic forced_rise;
  logic state_bad;
  logic apply_bad;
  logic link_bad;

  // TRANSFER AND FLUSH
  assign flush_start = (state_q == STATE_RUN) && (fatal_i || flush_i);
  assign ports_ready = &(~pending_q | (fe_idle_i & wr_port_idle_i & rd_port_idle_i));
  assign copy = (state_q == STATE_RUN) && !flush_start && (apply_q == APPLY_BUSY) &&
                (settle_q == '0) && ports_ready;
  assign resume_ok = !forced_end_i && !forced_seen_q && !fatal_i;
  assign forced_rise = forced_end_i && !forced_end_q;

  assign state_bad = !(state_q inside {STATE_RUN, STATE_FLUSH, STATE_SAFE});
  assign apply_bad = !(apply_q inside {APPLY_IDLE, APPLY_BUSY, APPLY_DONE, APPLY_REJECTED,
                                       APPLY_ABORTED});
  assign link_bad = !(link_q inside {LINK_ON, LINK_DROP, LINK_HOLD});

  always_comb begin
    state_d = state_q;
    apply_d = apply_q;
    pending_d = pending_q;
    settle_d = (settle_q != '0) ? settle_q - 1'b1 : settle_q;
    flush_count_d = flush_count_q;
    force_d = force_q;
    active_d = active_q;

    unique case (state_q)
      STATE_RUN: begin
        if (flush_start) begin
          state_d = STATE_FLUSH;
          pending_d = '0;
          settle_d = SettleW'(SettleCycles);
          flush_count_d = glb_cfg_i.flush_limit - 1'b1;
          force_d = (glb_cfg_i.flush_limit == '0);
          if (apply_i) begin
            apply_d = APPLY_REJECTED;
          end else if (apply_q == APPLY_BUSY) begin
            apply_d = APPLY_ABORTED;
          end
        end else begin
          if (copy) begin
            for (int unsigned p = 0; p < NumPorts; p++) begin
              if (pending_q[p]) begin
                active_d[p] = shadow_cfg_i[p];
              end
            end
            pending_d = '0;
            apply_d   = APPLY_DONE;
          end

          // A port taken in this cycle already has its latest shadow. It is left out of a
          // new request although its written flag is still high.
          if (apply_i) begin
            pending_d = (pending_q | shadow_written_i) & ~(copy ? pending_q : '0);
            if (pending_d != '0) begin
              apply_d  = APPLY_BUSY;
              settle_d = SettleW'(SettleCycles);
            end else begin
              apply_d = APPLY_DONE;
            end
          end
        end
      end

      STATE_FLUSH: begin
        if (apply_i) begin
          apply_d = APPLY_REJECTED;
        end
        if (flush_count_q != '0) begin
          flush_count_d = flush_count_q - 1'b1;
        end else begin
          force_d = 1'b1;
        end
        if (force_q) begin
          flush_count_d = '0;
        end
        if ((settle_q == '0) && wr_flush_done_i && rd_flush_done_i) begin
          state_d = STATE_SAFE;
        end
      end

      STATE_SAFE: begin
        if (apply_i) begin
          apply_d = APPLY_REJECTED;
        end
        if (resume_i && resume_ok) begin
          state_d = STATE_RUN;
          force_d = 1'b0;
        end
      end

      default: begin
        state_d = STATE_FLUSH;
        pending_d = '0;
        settle_d = SettleW'(SettleCycles);
        flush_count_d = glb_cfg_i.flush_limit - 1'b1;
        force_d = (glb_cfg_i.flush_limit == '0);
      end
    endcase

    if (apply_bad) begin
      apply_d   = APPLY_IDLE;
      pending_d = '0;
    end
  end

  // LINK RESTART
  // Drop the link request after a flush that saw a forced end, and raise it again once the
  // link has fallen. A lost message or a parked tracker may hold a line at the home, which
  // clears the bridge as owner and completes its snoops when the link goes down.
  always_comb begin
    forced_seen_d = forced_seen_q || forced_end_i || force_q;
    restart_d = restart_q;
    link_d = link_q;
    link_count_d = link_count_q;

    if (((state_q == STATE_FLUSH) && (state_d == STATE_SAFE) && forced_seen_d) ||
        ((state_q == STATE_SAFE) && forced_rise)) begin
      restart_d = 1'b1;
    end

    unique case (link_q)
      LINK_ON: begin
        if (restart_q) begin
          link_d = LINK_DROP;
          restart_d = 1'b0;
        end
      end
      LINK_DROP: begin
        if (!link_up_i) begin
          link_d = LINK_HOLD;
          link_count_d = LinkHoldW'(LinkHoldCycles - 1);
        end
      end
      LINK_HOLD: begin
        if (link_count_q != '0) begin
          link_count_d = link_count_q - 1'b1;
        end else begin
          link_d = LINK_ON;
        end
      end
      default: link_d = LINK_DROP;
    endcase
  end

  // OUTPUT FLOPS
  always_comb begin
    unique case (state_d)
      STATE_RUN: accept_en_d = ~pending_d;
      STATE_SAFE: accept_en_d = '1;
      default: accept_en_d = '0;
    endcase
    safe_d = (state_d == STATE_SAFE);
    flush_d = (state_d == STATE_FLUSH) || (state_d == STATE_SAFE);
    link_en_d = (link_d == LINK_ON);
  end

  // FAULTS
  always_comb begin
    fault_d = '0;
    if (state_bad || apply_bad || link_bad) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FC_PROTO;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_RUN;
      apply_q <= APPLY_IDLE;
      pending_q <= '0;
      settle_q <= '0;
      flush_count_q <= '0;
      force_q <= 1'b0;
      forced_seen_q <= 1'b0;
      restart_q <= 1'b0;
      forced_end_q <= 1'b0;
      link_q <= LINK_ON;
      link_count_q <= '0;
      active_q <= {NumPorts{PortCfgReset}};
      fault_q <= '0;
      accept_en_q <= '1;
      safe_q <= 1'b0;
      flush_q <= 1'b0;
      link_en_q <= 1'b1;
    end else begin
      state_q <= state_d;
      apply_q <= apply_d;
      pending_q <= pending_d;
      settle_q <= settle_d;
      flush_count_q <= flush_count_d;
      force_q <= force_d;
      forced_seen_q <= forced_seen_d;
      restart_q <= restart_d;
      forced_end_q <= forced_end_i;
      link_q <= link_d;
      link_count_q <= link_count_d;
      active_q <= active_d;
      fault_q <= fault_d;
      accept_en_q <= accept_en_d;
      safe_q <= safe_d;
      flush_q <= flush_d;
      link_en_q <= link_en_d;
    end
  end

  // OUTPUTS
  // The written flags clear in the copy cycle itself. A shadow write in that cycle keeps
  // its flag for the next transfer.
  assign shadow_taken_o = copy ? pending_q : '0;
  assign state_o = state_q;
  assign apply_status_o = apply_q;
  assign active_cfg_o = active_q;
  assign accept_en_o = accept_en_q;
  assign safe_o = safe_q;
  assign flush_o = flush_q;
  assign flush_force_o = force_q;
  assign link_en_o = link_en_q;
  assign fault_o = fault_q;

  // Only the flush limit is used here
  logic unused_glb;
  assign unused_glb = ^{glb_cfg_i.retry_max, glb_cfg_i.timeout_limit, glb_cfg_i.tick_div};

  // ASSERTIONS
  `CKB_ASSERT_KNOWN(state_known, state_q)
  `CKB_ASSERT_KNOWN(apply_known, apply_q)
  `CKB_ASSERT_KNOWN(accept_known, accept_en_o)
  `CKB_ASSERT_KNOWN(link_en_known, link_en_o)
  `CKB_ASSERT(taken_only_pending, (shadow_taken_o & ~pending_q) == '0)
  `CKB_ASSERT(taken_needs_idle,
              (shadow_taken_o & ~(fe_idle_i & wr_port_idle_i & rd_port_idle_i)) == '0)
  `CKB_ASSERT(pending_closed, (state_q == STATE_RUN) |-> ((accept_en_o & pending_q) == '0))
  `CKB_ASSERT(pending_only_busy, (pending_q != '0) |-> (apply_q == APPLY_BUSY))
  `CKB_ASSERT(flush_closes_ports, (state_q == STATE_FLUSH) |-> (accept_en_o == '0))
  `CKB_ASSERT(force_only_in_flush, force_q |-> flush_o)
  `CKB_ASSERT(outputs_follow_state,
              !state_bad && !$past(state_bad) |-> (safe_q == (state_q == STATE_SAFE)) &&
              (flush_q == (state_q != STATE_RUN)) && (link_en_q == (link_q == LINK_ON)))
  `CKB_ASSERT(safe_after_flush, (safe_o && !$past(safe_o)) |-> $past(state_q == STATE_FLUSH))
  `CKB_ASSERT(no_resume_after_forced,
              (forced_seen_q && (state_q == STATE_SAFE)) |=> (state_q == STATE_SAFE))
  `CKB_COVER(apply_done, apply_q == APPLY_BUSY ##1 apply_q == APPLY_DONE)
  `CKB_COVER(apply_aborted, apply_q == APPLY_BUSY ##1 apply_q == APPLY_ABORTED)
  `CKB_COVER(link_restart, link_q == LINK_HOLD)

endmodule
