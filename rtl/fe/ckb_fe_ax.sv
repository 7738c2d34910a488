// AW or AR ingress: pin register, flow limits, parity check, window match and translation.
module ckb_fe_ax
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned IdW = 6,
    parameter int unsigned BusLog2 = 5,  // bytes per beat, log2
    parameter int unsigned PortIdx = 0,
    parameter bit IsWrite = 1'b1,
    parameter ckb_inj_point_e InjPoint = INJ_AW,
    parameter ckb_fault_e AddrCode = FC_AW_ADDR_PAR,
    parameter ckb_fault_e CtlCode = FC_AW_CTL_PAR
) (
    input logic clk_i,
    input logic rst_ni,

    // PINS
    input  logic                   valid_i,
    output logic                   ready_o,
    input  logic [        IdW-1:0] id_i,
    input  logic [      AddrW-1:0] addr_i,
    input  logic [    AxiLenW-1:0] len_i,
    input  logic [            2:0] size_i,
    input  logic [            1:0] burst_i,
    input  logic                   lock_i,
    input  logic [            3:0] cache_i,
    input  logic [            2:0] prot_i,
    input  logic [            3:0] qos_i,
    input  logic [  AddrBytes-1:0] addr_par_i,
    input  logic [AxiCtlBytes-1:0] ctl_par_i,

    // CONTROL
    input logic                     accept_en_i,
    input logic                     safe_i,
    input ckb_fe_win_t [NumWin-1:0] win_i,

    // FLOW LIMITS
    input  logic                  beat_done_i,     // one owed beat arrived (W) or left (R)
    input  logic                  close_i,         // one waiting line got its last beat
    input  logic                  retire_i,        // a burst not walked line by line finished
    input  logic [BurstBeatW-1:0] retire_beats_i,
    input  logic [  LineCntW-1:0] retire_lines_i,
    output logic                  owed_zero_o,     // no beat or line owed
    output logic                  mute_taken_o,    // a burst that is never answered was checked

    // CHECKED BURST
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output ckb_fe_ax_t out_o,

    // SAFETY
    output ckb_fault_t fault_o,
    input  ckb_inj_t   inj_i,
    input  logic       inj_yield_i,  // another port takes the flip in this cycle
    output logic       inj_want_o,
    output logic       inj_fire_o
);

  localparam int unsigned CtlW = 8 * AxiCtlBytes;
  localparam int unsigned XferW = AddrBytes + AxiCtlBytes + CtlW + AddrW;
  localparam int unsigned SliceDepth = 4;
  localparam int unsigned SliceCntW = $clog2(SliceDepth + 1);

  typedef struct packed {
    logic [AxiCtlBytes-1:0] ctl_par;
    logic [AddrBytes-1:0] addr_par;
    logic [CtlW-1:0] ctl;  // the five control bytes in parity order
    logic [AddrW-1:0] addr;
  } xfer_t;

  // The counts taken at the pins travel beside the transfer, out of reach of the injected flip
  typedef struct packed {
    logic [BurstBeatW-1:0] beats;
    logic [AxiLenW-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    xfer_t xfer;
  } pin_t;

  typedef struct packed {
    logic [BurstBeatW-1:0] beats;
    logic [LineCntW-1:0] lines;
    xfer_t xfer;
  } flip_t;

  typedef struct packed {
    logic mute;  // ID, LEN or shape byte bad
    logic attr_bad;  // address, cache or protection byte bad
    logic miss;
    logic [AddrW-1:0] xaddr;
    logic [AddrBytes-1:0] xapar;
    logic [BurstBeatW-1:0] beats;
    logic [LineCntW-1:0] lines;
    logic [CtlW-1:0] ctl;
  } slot_t;

  logic run_q;
  logic [WBeatCntW-1:0] beats_q, owed;
  logic [LineCntW-1:0] lines_q, pin_lines;
  logic [LineCntW+1:0] waiting;
  logic room, take_pin;

  logic [CtlW-1:0] pin_ctl;
  pin_t pin_d, pin_q;
  logic pin_valid_q;
  flip_t flip_q;  // the transfer after the injected flip, ahead of its check
  logic flip_valid_q;
  xfer_t flipped, checked;
  logic inj_live, inj_hit, inj_fired_q;

  logic [AddrBytes-1:0] addr_bad;
  logic [AxiCtlBytes-1:0] ctl_bad;
  logic [NumWin-1:0] win_hit;
  logic [$clog2(NumWin)-1:0] win_sel;
  logic [WinBaseW-1:0] page, xpage;
  logic [AddrW-1:0] xaddr;
  logic [AddrBytes-1:0] xapar;
  slot_t checked_slot, head_slot;
  ckb_fault_t fault_q, fault_d;

  logic [SliceCntW-1:0] slice_count;
  logic slice_room, slice_push_ready;
  logic head_valid, accept;
  logic [AxiLenW-1:0] head_len;
  logic [2:0] head_size;
  logic [1:0] head_burst;
  ckb_burst_e walked_burst;
  logic shape_bad;
  logic out_valid_q;
  ckb_fe_ax_t out_q, out_d;

  logic retire;
  logic [BurstBeatW-1:0] retire_beats;
  logic [LineCntW-1:0] retire_lines;

  `include "ckb_assert.svh"

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // FLOW LIMITS
  // The burst in the pin register joins the counts one cycle after its handshake, so the limits
  // add it here. Only the length compare sees the pins. The line limit takes the burst's beats in
  // that cycle, an upper bound on its lines, because the line count of the pin register is too
  // slow for the path to AWREADY.
  assign owed = beats_q + (pin_valid_q ? WBeatCntW'(pin_q.beats) : '0);
  assign waiting = (LineCntW + 2)'(lines_q) + (pin_valid_q ? (LineCntW + 2)'(pin_q.beats) : '0);
  assign room = (owed <= WBeatCntW'(FlowBeatMax - 1)) &&
      ({2'b0, len_i} <= (WBeatCntW'(FlowBeatMax - 1) - owed)) &&
      (!IsWrite || (waiting < (LineCntW + 2)'(WaitLinesMax)));

  // The pin and flip registers always move on, so the slice behind them keeps a place for each
  assign slice_room = ({1'b0, slice_count} + (SliceCntW + 1)'(pin_valid_q) +
                       (SliceCntW + 1)'(flip_valid_q)) <
      (SliceCntW + 1)'(SliceDepth);
  assign ready_o = slice_room && run_q && accept_en_i && (!valid_i || room);
  assign take_pin = valid_i && ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
      lines_q <= '0;
    end else begin
      beats_q <= beats_q + (pin_valid_q ? WBeatCntW'(pin_q.beats) : '0) -
          WBeatCntW'(beat_done_i) - (retire ? WBeatCntW'(retire_beats) : '0);
      if (IsWrite) begin
        lines_q <= lines_q + (pin_valid_q ? pin_lines : '0) - LineCntW'(close_i) -
            (retire ? retire_lines : '0);
      end
    end
  end

  assign owed_zero_o = (beats_q == '0) && (lines_q == '0) && !pin_valid_q && !flip_valid_q;

  // A read that is never answered owes no R beats, so its count is returned when it is checked
  if (IsWrite) begin : g_retire_write
    assign retire = retire_i;
    assign retire_beats = retire_beats_i;
    assign retire_lines = retire_lines_i;

    `CKB_ASSERT(a_retire_lines_counted, retire |-> (retire_lines <= lines_q))
  end else begin : g_retire_read
    logic unused_retire;
    assign unused_retire = retire_i ^ (^retire_beats_i) ^ (^retire_lines_i);
    assign retire = flip_valid_q && checked_slot.mute;
    assign retire_beats = flip_q.beats;
    assign retire_lines = '0;
  end

  assign mute_taken_o = flip_valid_q && checked_slot.mute;

  // PIN REGISTER
  assign pin_ctl = axi_ctl_bytes(
      AxiIdW'(id_i), len_i, size_i, burst_i, lock_i, cache_i, qos_i, prot_i
  );

  always_comb begin
    pin_d.xfer  = '{ctl_par: ctl_par_i, addr_par: addr_par_i, ctl: pin_ctl, addr: addr_i};
    pin_d.beats = BurstBeatW'(len_i) + 1'b1;
    pin_d.len   = len_i;
    pin_d.size  = size_i;
    pin_d.burst = burst_i;
  end

  // Counted from the pin register, to keep the input pins off the line count
  always_comb begin
    pin_lines = '0;
    if (IsWrite) begin
      pin_lines = line_pieces_m1(pin_q.xfer.addr[PageOffW-1:0], pin_q.len,
                                 walk_size(pin_q.size, 3'(BusLog2)),
                                 walk_burst(pin_q.burst, pin_q.len)) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
    end else begin
      pin_valid_q <= take_pin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pin) begin
      pin_q <= pin_d;
    end
  end

  // INJECTION
  assign inj_live = inj_i.armed && (inj_i.point == InjPoint) && !inj_fired_q;
  assign inj_hit = inj_live && !inj_yield_i;
  assign inj_want_o = inj_live && pin_valid_q;
  assign inj_fire_o = inj_hit && pin_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  assign flipped = inj_hit ? (pin_q.xfer ^ (XferW'(1) << inj_i.bit_idx)) : pin_q.xfer;

  // The flip is registered before the check to keep the arm off the check and window paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_valid_q <= 1'b0;
    end else begin
      flip_valid_q <= pin_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_valid_q) begin
      flip_q <= '{beats: pin_q.beats, lines: pin_lines, xfer: flipped};
    end
  end

  assign checked = flip_q.xfer;

  // PARITY CHECK
  for (genvar b = 0; b < AddrBytes; b++) begin : g_addr_chk
    assign addr_bad[b] = par_bad(checked.addr[8*b+:8], checked.addr_par[b]);
  end
  for (genvar b = 0; b < AxiCtlBytes; b++) begin : g_ctl_chk
    assign ctl_bad[b] = par_bad(checked.ctl[8*b+:8], checked.ctl_par[b]);
  end

  // WINDOWS
  for (genvar w = 0; w < NumWin; w++) begin : g_win
    assign win_hit[w] = win_i[w].en && (((page ^ win_i[w].base) & win_i[w].mask) == '0);
  end

  assign page = checked.addr[AddrW-1:WinGranW];

  always_comb begin
    win_sel = '0;
    for (int w = NumWin - 1; w >= 0; w--) begin
      if (win_hit[w]) begin
        win_sel = w[$clog2(NumWin)-1:0];
      end
    end
  end

  assign xpage = (win_hit == '0) ? page :
      ((page & ~win_i[win_sel].mask) | (win_i[win_sel].target & win_i[win_sel].mask));
  assign xaddr = {xpage, checked.addr[WinGranW-1:0]};

  // Translation keeps the carried address parity and flips it by the changed bits
  for (genvar b = 0; b < AddrBytes; b++) begin : g_apar
    assign xapar[b] = checked.addr_par[b] ^ (^(checked.addr[8*b+:8] ^ xaddr[8*b+:8]));
  end

  assign checked_slot = '{
          mute: ctl_bad[CtlParId] || ctl_bad[CtlParLen] || ctl_bad[CtlParShape],
          attr_bad: (|addr_bad) || ctl_bad[CtlParAttr] || ctl_bad[CtlParProt],
          miss: (win_hit == '0),
          xaddr: xaddr,
          xapar: xapar,
          beats: flip_q.beats,
          lines: flip_q.lines,
          ctl: checked.ctl
      };

  // FAULTS
  // Reported as the burst is checked, so bursts queued ahead cannot delay them
  always_comb begin
    fault_d = '{valid: flip_valid_q, code: FC_NONE, index: 8'(PortIdx)};
    if (checked_slot.mute) begin
      fault_d.code = CtlCode;
    end else if (checked_slot.attr_bad) begin
      fault_d.code = AddrCode;
    end else if (checked_slot.miss) begin
      fault_d.code = FC_WIN_MISS;
    end else begin
      fault_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  // SLICE
  ckb_fifo #(
      .Width($bits(slot_t)),
      .Depth(SliceDepth)
  ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(flip_valid_q),
      .push_ready_o(slice_push_ready),
      .push_data_i (checked_slot),
      .pop_valid_o (head_valid),
      .pop_ready_i (accept),
      .pop_data_o  (head_slot),
      .count_o     (slice_count)
  );

  assign accept = head_valid && (!out_valid_q || out_ready_i);

  // DECISION
  assign head_len = head_slot.ctl[8+:AxiLenW];
  assign head_burst = head_slot.ctl[16+:2];
  assign head_size = head_slot.ctl[18+:3];
  assign walked_burst = walk_burst(head_burst, head_len);

  assign shape_bad = (head_burst == 2'b11) || (head_size > 3'(BusLog2)) ||
      ((head_burst == AXI_BURST_WRAP) && ((walked_burst != AXI_BURST_WRAP) ||
       ((head_slot.xaddr[PageOffW-1:0] & size_mask(
      head_size
  )) != '0)));

  always_comb begin
    out_d = '{
        act: ACT_DO,
        resp: AXI_RESP_OKAY,
        id: head_slot.ctl[0+:AxiIdW],
        addr: head_slot.xaddr,
        apar: head_slot.xapar,
        len: head_len,
        size: walk_size(head_size, 3'(BusLog2)),
        burst: walked_burst,
        count_beats: head_slot.beats,
        count_lines: head_slot.lines
    };
    if (head_slot.mute) begin
      out_d.act = ACT_MUTE;
    end else if (head_slot.attr_bad || head_slot.miss || shape_bad || safe_i) begin
      out_d.act  = ACT_SKIP;
      out_d.resp = (head_slot.miss && !head_slot.attr_bad && !safe_i) ? AXI_RESP_DECERR :
          AXI_RESP_SLVERR;
    end
  end

  // CHECKED BURST REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (accept) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  `CKB_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_o)
  `CKB_ASSERT(a_slice_never_full, flip_valid_q |-> slice_push_ready)
  `CKB_ASSERT(a_beats_limit, beats_q <= WBeatCntW'(FlowBeatMax))
  `CKB_ASSERT(a_beats_no_underflow, beat_done_i |-> (beats_q != '0))
  `CKB_ASSERT(a_lines_no_underflow, close_i |-> (lines_q != '0))
  `CKB_ASSERT(a_retire_counted, retire |-> (WBeatCntW'(retire_beats) <= beats_q))
  `CKB_ASSERT(a_lines_need_beats, (beats_q == '0) |-> (lines_q == '0))
  `CKB_ASSERT(a_no_ready_in_reset, !run_q |-> !ready_o)
  `CKB_ASSERT_KNOWN(a_fault_known, fault_o.valid)

endmodule
