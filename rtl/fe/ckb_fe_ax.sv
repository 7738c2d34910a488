// AW or AR ingress: pin slice, parity check, window match and translation.
module ckb_fe_ax
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned IdW = 6,
    parameter int unsigned BusLog2 = 5,  // bytes per beat, log2
    parameter int unsigned PortIdx = 0,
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

    // ACCEPTANCE
    input  logic                       accept_en_i,       // pins
    input  logic                       accept_open_i,     // slice output
    input  logic                       safe_i,
    input  ckb_fe_win_t [  NumWin-1:0] win_i,
    output logic                       head_valid_o,      // burst waiting at the slice output
    output logic        [ AxiLenW-1:0] head_len_o,
    output logic        [LineCntW-1:0] head_pieces_m1_o,
    output logic                       head_mute_o,       // will never be answered
    input  logic                       room_i,            // flow limits allow the head
    output logic                       accept_o,

    // CHECKED BURST
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output ckb_fe_ax_t out_o,

    // SAFETY
    output ckb_fault_t fault_o,
    input  ckb_inj_t   inj_i,
    output logic       inj_fire_o
);

  localparam int unsigned CtlW = 8 * AxiCtlBytes;
  localparam int unsigned XferW = AddrBytes + AxiCtlBytes + CtlW + AddrW;

  typedef struct packed {
    logic [AxiCtlBytes-1:0] ctl_par;
    logic [AddrBytes-1:0] addr_par;
    logic [CtlW-1:0] ctl;  // the five control bytes in parity order
    logic [AddrW-1:0] addr;
  } xfer_t;

  logic  run_q;
  xfer_t pin_xfer;
  logic  slice_ready;
  logic  head_valid;
  xfer_t head_raw, head;
  logic inj_hit, inj_fired_q;
  logic accept;

  logic [NumWin-1:0] win_hit;
  logic [$clog2(NumWin)-1:0] win_sel;
  logic [WinBaseW-1:0] page, xpage;
  logic [AddrW-1:0] xaddr;
  logic [AddrBytes-1:0] xapar;

  logic [AxiIdW-1:0] head_id;
  logic [AxiLenW-1:0] head_len;
  logic [2:0] head_size;
  logic [1:0] head_burst;
  logic [AddrBytes-1:0] addr_bad;
  logic [AxiCtlBytes-1:0] ctl_bad;
  logic mute, attr_bad, miss, shape_bad;

  logic out_valid_q;
  ckb_fe_ax_t out_q, out_d;
  ckb_fault_t fault_q, fault_d;

  // PIN SLICE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign pin_xfer = '{
          ctl_par: ctl_par_i,
          addr_par: addr_par_i,
          ctl:
          axi_ctl_bytes
          (
              AxiIdW'(id_i), len_i, size_i, burst_i, lock_i, cache_i, qos_i, prot_i
          ),
          addr: addr_i
      };

  ckb_skid #(
      .Width(XferW)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_i && ready_o),
      .in_ready_o (slice_ready),
      .in_data_i  (pin_xfer),
      .out_valid_o(head_valid),
      .out_ready_i(accept),
      .out_data_o (head_raw)
  );

  assign ready_o = slice_ready && run_q && accept_en_i;

  // INJECTION
  assign inj_hit = inj_i.armed && (inj_i.point == InjPoint) && !inj_fired_q;
  assign head = inj_hit ? (head_raw ^ (XferW'(1) << inj_i.bit_idx)) : head_raw;
  assign inj_fire_o = inj_hit && accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  // HEAD FIELDS
  assign head_id = head.ctl[0+:AxiIdW];
  assign head_len = head.ctl[8+:AxiLenW];
  assign head_burst = head.ctl[16+:2];
  assign head_size = head.ctl[18+:3];

  for (genvar b = 0; b < AddrBytes; b++) begin : g_addr_chk
    assign addr_bad[b] = par_bad(head.addr[8*b+:8], head.addr_par[b]);
  end
  for (genvar b = 0; b < AxiCtlBytes; b++) begin : g_ctl_chk
    assign ctl_bad[b] = par_bad(head.ctl[8*b+:8], head.ctl_par[b]);
  end

  assign mute = ctl_bad[CtlParId] || ctl_bad[CtlParLen] || ctl_bad[CtlParShape];
  assign attr_bad = (|addr_bad) || ctl_bad[CtlParAttr] || ctl_bad[CtlParProt];

  assign head_valid_o = head_valid;
  assign head_len_o = head_len;
  assign head_mute_o = mute;
  assign head_pieces_m1_o = line_pieces_m1(
      head.addr[PageOffW-1:0],
      head_len,
      walk_size(
          head_size, 3'(BusLog2)
      ),
      walk_burst(
          head_burst, head_len)
  );

  assign accept = head_valid && room_i && accept_open_i && (!out_valid_q || out_ready_i);
  assign accept_o = accept;

  // WINDOWS
  for (genvar w = 0; w < NumWin; w++) begin : g_win
    assign win_hit[w] = win_i[w].en && (((page ^ win_i[w].base) & win_i[w].mask) == '0);
  end

  assign page = head.addr[AddrW-1:WinGranW];

  always_comb begin
    win_sel = '0;
    for (int w = NumWin - 1; w >= 0; w--) begin
      if (win_hit[w]) begin
        win_sel = w[$clog2(NumWin)-1:0];
      end
    end
  end

  assign miss = (win_hit == '0);
  assign xpage = miss ? page :
      ((page & ~win_i[win_sel].mask) | (win_i[win_sel].target & win_i[win_sel].mask));
  assign xaddr = {xpage, head.addr[WinGranW-1:0]};

  // Translation keeps the carried address parity and flips it by the changed bits
  for (genvar b = 0; b < AddrBytes; b++) begin : g_apar
    assign xapar[b] = head.addr_par[b] ^ (^(head.addr[8*b+:8] ^ xaddr[8*b+:8]));
  end

  // DECISION
  assign shape_bad = (head_burst == 2'b11) ||
      (head_size > 3'(BusLog2)) ||
      ((head_burst == AXI_BURST_WRAP) &&
       ((walk_burst(
      head_burst, head_len
  ) != AXI_BURST_WRAP) || ((head.addr[PageOffW-1:0] & size_mask(
      head_size
  )) != '0)));

  always_comb begin
    out_d = '{
        act: ACT_DO,
        resp: AXI_RESP_OKAY,
        id: head_id,
        addr: xaddr,
        apar: xapar,
        len: head_len,
        size: walk_size(head_size, 3'(BusLog2)),
        burst: walk_burst(head_burst, head_len)
    };
    if (mute) begin
      out_d.act = ACT_MUTE;
    end else if (attr_bad || miss || shape_bad || safe_i) begin
      out_d.act  = ACT_SKIP;
      out_d.resp = (miss && !safe_i) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    end
  end

  always_comb begin
    fault_d = '{valid: 1'b0, code: FC_NONE, index: 8'(PortIdx)};
    if (accept) begin
      if (mute) begin
        fault_d.valid = 1'b1;
        fault_d.code  = CtlCode;
      end else if (attr_bad) begin
        fault_d.valid = 1'b1;
        fault_d.code  = AddrCode;
      end else if (miss) begin
        fault_d.valid = 1'b1;
        fault_d.code  = FC_WIN_MISS;
      end
    end
  end

  // CHECKED BURST REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (accept) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      fault_q <= fault_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_o)
  `CKB_ASSERT(a_no_accept_when_closed, accept |-> accept_open_i)
  `CKB_ASSERT_KNOWN(a_fault_known, fault_o.valid)

endmodule
