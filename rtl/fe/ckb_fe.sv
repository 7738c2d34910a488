// AXI4 front end of one port: ingress checks, windows, line split and assembly, B and R.
module ckb_fe
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW = 6,
    parameter int unsigned PortIdx = 0,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AW
    input  logic                   awvalid_i,
    output logic                   awready_o,
    input  logic [        IdW-1:0] awid_i,
    input  logic [      AddrW-1:0] awaddr_i,
    input  logic [    AxiLenW-1:0] awlen_i,
    input  logic [            2:0] awsize_i,
    input  logic [            1:0] awburst_i,
    input  logic                   awlock_i,
    input  logic [            3:0] awcache_i,
    input  logic [            2:0] awprot_i,
    input  logic [            3:0] awqos_i,
    input  logic [  AddrBytes-1:0] awaddr_par_i,
    input  logic [AxiCtlBytes-1:0] awctl_par_i,

    // W
    input  logic               wvalid_i,
    output logic               wready_o,
    input  logic [  DataW-1:0] wdata_i,
    input  logic [  StrbW-1:0] wstrb_i,
    input  logic               wlast_i,
    input  logic [  StrbW-1:0] wdata_par_i,
    input  logic [StrbW/8-1:0] wstrb_par_i,
    input  logic               wlast_par_i,

    // B
    output logic           bvalid_o,
    input  logic           bready_i,
    output logic [IdW-1:0] bid_o,
    output logic [    1:0] bresp_o,
    output logic [    1:0] bpar_o,

    // AR
    input  logic                   arvalid_i,
    output logic                   arready_o,
    input  logic [        IdW-1:0] arid_i,
    input  logic [      AddrW-1:0] araddr_i,
    input  logic [    AxiLenW-1:0] arlen_i,
    input  logic [            2:0] arsize_i,
    input  logic [            1:0] arburst_i,
    input  logic                   arlock_i,
    input  logic [            3:0] arcache_i,
    input  logic [            2:0] arprot_i,
    input  logic [            3:0] arqos_i,
    input  logic [  AddrBytes-1:0] araddr_par_i,
    input  logic [AxiCtlBytes-1:0] arctl_par_i,

    // R
    output logic             rvalid_o,
    input  logic             rready_i,
    output logic [  IdW-1:0] rid_o,
    output logic [DataW-1:0] rdata_o,
    output logic [      1:0] rresp_o,
    output logic             rlast_o,
    output logic [StrbW-1:0] rdata_par_o,
    output logic [      1:0] rctl_par_o,

    // CONFIGURATION AND CONTROL
    /* verilator lint_off UNUSEDSIGNAL */  // domain mode and QoS are read by the engines
    input  ckb_port_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          accept_en_i,  // AW and AR acceptance
    input  logic          safe_i,       // answer new bursts with SLVERR
    output logic          idle_o,       // nothing accepted and unanswered

    // LINES TO THE ENGINES
    output logic       wline_valid_o,
    input  logic       wline_ready_i,
    output ckb_wline_t wline_o,
    output logic       rline_valid_o,
    input  logic       rline_ready_i,
    output ckb_rline_t rline_o,

    // RESPONSES FROM THE ENGINES
    input  logic                      b_valid_i,
    output logic                      b_ready_o,
    input  logic      [   AxiIdW-1:0] b_id_i,
    input  ckb_resp_e                 b_resp_i,
    input  logic                      r_valid_i,
    output logic                      r_ready_o,
    input  logic      [   AxiIdW-1:0] r_id_i,
    input  logic      [    HalfW-1:0] r_data_i,   // one buffer row
    input  logic      [HalfBytes-1:0] r_par_i,
    input  ckb_resp_e                 r_resp_i,
    input  logic                      r_last_i,
    input  logic                      r_upper_i,  // 128-bit port: upper half of the row

    // SAFETY
    output ckb_fault_t [5:0] fault_o,      // AW, W, AR, B egress, R egress, WLAST
    input  ckb_inj_t         inj_i,
    input  logic             inj_yield_i,  // a port ahead takes the flip in this cycle
    output logic             inj_want_o,   // a transfer would take the flip, before the yield
    output logic             inj_fire_o
);

  localparam int unsigned BusLog2 = $clog2(StrbW);
  localparam int unsigned BurstCntW = 10;

  ckb_fe_win_t [NumWin-1:0] win_q;

  logic aw_valid, aw_ready, aw_owed_zero, aw_mute_taken;
  ckb_fe_ax_t aw;
  logic wgen_busy;
  logic beat_valid, beat_ready, beat_taken, close_taken;
  ckb_fe_beat_t beat;
  logic retire;
  logic [BurstBeatW-1:0] retire_beats;
  logic [LineCntW-1:0] retire_lines;
  logic wline_busy;

  logic ar_valid, ar_ready, ar_owed_zero;
  ckb_fe_ax_t ar;

  logic [BurstCntW-1:0] wbursts_q;
  logic [4:0] inj_want;
  logic [4:0] inj_fire;
  logic inj_fire_q;

  // WINDOWS
  // Registered, so a change reaches the match one cycle later. A burst taken at the pins in the
  // cycle that acceptance reopens is matched no earlier than the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      for (int w = 0; w < NumWin; w++) begin
        win_q[w].en <= cfg_i.win[w].en;
        win_q[w].base <= cfg_i.win[w].base;
        win_q[w].target <= cfg_i.win[w].target;
        for (int unsigned j = 0; j < WinBaseW; j++) begin
          win_q[w].mask[j] <= (j + WinGranW) >= 32'(cfg_i.win[w].size_log2);
        end
      end
    end
  end

  // AW
  ckb_fe_ax #(
      .IdW     (IdW),
      .BusLog2 (BusLog2),
      .PortIdx (PortIdx),
      .IsWrite (1'b1),
      .InjPoint(INJ_AW),
      .AddrCode(FC_AW_ADDR_PAR),
      .CtlCode (FC_AW_CTL_PAR)
  ) u_aw (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (awvalid_i),
      .ready_o       (awready_o),
      .id_i          (awid_i),
      .addr_i        (awaddr_i),
      .len_i         (awlen_i),
      .size_i        (awsize_i),
      .burst_i       (awburst_i),
      .lock_i        (awlock_i),
      .cache_i       (awcache_i),
      .prot_i        (awprot_i),
      .qos_i         (awqos_i),
      .addr_par_i    (awaddr_par_i),
      .ctl_par_i     (awctl_par_i),
      .accept_en_i   (accept_en_i),
      .safe_i        (safe_i),
      .win_i         (win_q),
      .beat_done_i   (beat_taken),
      .close_i       (close_taken),
      .retire_i      (retire),
      .retire_beats_i(retire_beats),
      .retire_lines_i(retire_lines),
      .owed_zero_o   (aw_owed_zero),
      .mute_taken_o  (aw_mute_taken),
      .out_valid_o   (aw_valid),
      .out_ready_i   (aw_ready),
      .out_o         (aw),
      .fault_o       (fault_o[0]),
      .inj_i         (inj_i),
      .inj_yield_i   (inj_yield_i),
      .inj_want_o    (inj_want[0]),
      .inj_fire_o    (inj_fire[0])
  );

  // W
  ckb_fe_wgen #(
      .BusLog2(BusLog2)
  ) u_wgen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .aw_valid_i  (aw_valid),
      .aw_ready_o  (aw_ready),
      .aw_i        (aw),
      .busy_o      (wgen_busy),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o      (beat)
  );

  ckb_fe_wline #(
      .DataW  (DataW),
      .PortIdx(PortIdx)
  ) u_wline (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wvalid_i      (wvalid_i),
      .wready_o      (wready_o),
      .wdata_i       (wdata_i),
      .wstrb_i       (wstrb_i),
      .wlast_i       (wlast_i),
      .wdata_par_i   (wdata_par_i),
      .wstrb_par_i   (wstrb_par_i),
      .wlast_par_i   (wlast_par_i),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_i        (beat),
      .beat_taken_o  (beat_taken),
      .close_taken_o (close_taken),
      .retire_o      (retire),
      .retire_beats_o(retire_beats),
      .retire_lines_o(retire_lines),
      .wline_valid_o (wline_valid_o),
      .wline_ready_i (wline_ready_i),
      .wline_o       (wline_o),
      .busy_o        (wline_busy),
      .fault_o       (fault_o[1]),
      .wlast_fault_o (fault_o[5]),
      .inj_i         (inj_i),
      .inj_yield_i   (inj_yield_i),
      .inj_want_o    (inj_want[1]),
      .inj_fire_o    (inj_fire[1])
  );

  // AR
  ckb_fe_ax #(
      .IdW     (IdW),
      .BusLog2 (BusLog2),
      .PortIdx (PortIdx),
      .IsWrite (1'b0),
      .InjPoint(INJ_AR),
      .AddrCode(FC_AR_ADDR_PAR),
      .CtlCode (FC_AR_CTL_PAR)
  ) u_ar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (arvalid_i),
      .ready_o       (arready_o),
      .id_i          (arid_i),
      .addr_i        (araddr_i),
      .len_i         (arlen_i),
      .size_i        (arsize_i),
      .burst_i       (arburst_i),
      .lock_i        (arlock_i),
      .cache_i       (arcache_i),
      .prot_i        (arprot_i),
      .qos_i         (arqos_i),
      .addr_par_i    (araddr_par_i),
      .ctl_par_i     (arctl_par_i),
      .accept_en_i   (accept_en_i),
      .safe_i        (safe_i),
      .win_i         (win_q),
      .beat_done_i   (rvalid_o && rready_i),
      .close_i       (1'b0),
      .retire_i      (1'b0),
      .retire_beats_i('0),
      .retire_lines_i('0),
      .owed_zero_o   (ar_owed_zero),
      // Reads return the count of a muted burst inside the slice
      /* verilator lint_off PINCONNECTEMPTY */
      .mute_taken_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid_o   (ar_valid),
      .out_ready_i   (ar_ready),
      .out_o         (ar),
      .fault_o       (fault_o[2]),
      .inj_i         (inj_i),
      .inj_yield_i   (inj_yield_i),
      .inj_want_o    (inj_want[2]),
      .inj_fire_o    (inj_fire[2])
  );

  ckb_fe_rgen #(
      .PortIdx(PortIdx)
  ) u_rgen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ar_valid_i   (ar_valid),
      .ar_ready_o   (ar_ready),
      .ar_i         (ar),
      .rline_valid_o(rline_valid_o),
      .rline_ready_i(rline_ready_i),
      .rline_o      (rline_o)
  );

  // B AND R
  ckb_fe_b #(
      .IdW    (IdW),
      .PortIdx(PortIdx)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .b_valid_i  (b_valid_i),
      .b_ready_o  (b_ready_o),
      .b_id_i     (b_id_i),
      .b_resp_i   (b_resp_i),
      .bvalid_o   (bvalid_o),
      .bready_i   (bready_i),
      .bid_o      (bid_o),
      .bresp_o    (bresp_o),
      .bpar_o     (bpar_o),
      .fault_o    (fault_o[3]),
      .inj_i      (inj_i),
      .inj_yield_i(inj_yield_i),
      .inj_want_o (inj_want[3]),
      .inj_fire_o (inj_fire[3])
  );

  ckb_fe_r #(
      .DataW  (DataW),
      .IdW    (IdW),
      .PortIdx(PortIdx)
  ) u_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .r_valid_i  (r_valid_i),
      .r_ready_o  (r_ready_o),
      .r_id_i     (r_id_i),
      .r_data_i   (r_data_i),
      .r_par_i    (r_par_i),
      .r_resp_i   (r_resp_i),
      .r_last_i   (r_last_i),
      .r_upper_i  (r_upper_i),
      .rvalid_o   (rvalid_o),
      .rready_i   (rready_i),
      .rid_o      (rid_o),
      .rdata_o    (rdata_o),
      .rresp_o    (rresp_o),
      .rlast_o    (rlast_o),
      .rdata_par_o(rdata_par_o),
      .rctl_par_o (rctl_par_o),
      .fault_o    (fault_o[4]),
      .inj_i      (inj_i),
      .inj_yield_i(inj_yield_i),
      .inj_want_o (inj_want[4]),
      .inj_fire_o (inj_fire[4])
  );

  // Registered to keep the handshake logic off the safety unit's input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fire_q <= 1'b0;
    end else begin
      inj_fire_q <= |inj_fire;
    end
  end

  assign inj_fire_o = inj_fire_q;
  assign inj_want_o = |inj_want;

  // OUTSTANDING WRITE BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbursts_q <= '0;
    end else begin
      wbursts_q <= wbursts_q + BurstCntW'(awvalid_i && awready_o) - BurstCntW'(aw_mute_taken) -
          BurstCntW'(bvalid_o && bready_i);
    end
  end

  // Every accepted burst is counted until it is answered, or until its W beats are taken when it
  // is never answered.
  assign idle_o = aw_owed_zero && ar_owed_zero && (wbursts_q == '0) && !aw_valid && !ar_valid &&
      !wgen_busy && !wline_busy;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_b_has_burst, bvalid_o && bready_i |-> (wbursts_q != '0))
  `CKB_ASSERT(a_burst_count_range, wbursts_q < BurstCntW'(1023))
  `CKB_ASSERT(a_one_fire, $onehot0(inj_fire))
  `CKB_ASSERT(a_one_want, $onehot0(inj_want))
  `CKB_ASSERT(a_yield_no_fire, inj_yield_i |-> inj_fire == '0)

  // AXI sources hold valid and payload until ready
  `CKB_ASSUME(m_aw_hold, awvalid_i && !awready_o |=> awvalid_i)
  `CKB_ASSUME(m_aw_stable, awvalid_i && !awready_o |=> $stable
                           ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awaddr_par_i,
                             awctl_par_i}))
  `CKB_ASSUME(m_w_hold, wvalid_i && !wready_o |=> wvalid_i)
  `CKB_ASSUME(m_w_stable, wvalid_i && !wready_o |=> $stable
                          ({wdata_i, wstrb_i, wlast_i, wdata_par_i, wstrb_par_i, wlast_par_i}))
  `CKB_ASSUME(m_ar_hold, arvalid_i && !arready_o |=> arvalid_i)
  `CKB_ASSUME(m_ar_stable, arvalid_i && !arready_o |=> $stable
                           ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, araddr_par_i,
                             arctl_par_i}))
  `CKB_ASSUME(m_b_hold, b_valid_i && !b_ready_o |=> b_valid_i && $stable({b_id_i, b_resp_i}))
  `CKB_ASSUME(m_r_hold, r_valid_i && !r_ready_o |=> r_valid_i && $stable
                        ({r_id_i, r_data_i, r_par_i, r_resp_i, r_last_i, r_upper_i}))
  // verilator lint_on SYNCASYNCNET

endmodule
