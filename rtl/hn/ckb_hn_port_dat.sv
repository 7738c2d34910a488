// DAT in channel of one agent port: credits, checks, the beat buffer and write-line pairing.
module ckb_hn_port_dat
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic up_i,
    input logic live_i,

    // PINS
    input  logic                   dati_valid_i,
    input  logic [    DatHdrW-1:0] dati_hdr_i,
    input  logic [DatHdrBytes-1:0] dati_hpar_i,
    input  logic [      HalfW-1:0] dati_data_i,
    input  logic [  FlitBytes-1:0] dati_dpar_i,
    output logic                   dati_crd_o,

    // INJECTION
    input  logic [DatInjW-1:0] flip_i,         // pin register order
    input  logic               inj_en_i,
    output logic               inj_fire_o,
    input  logic [  BeatW-1:0] buf_flip_i,
    input  logic               buf_inj_en_i,
    output logic               buf_inj_fire_o,

    // RELEASE QUEUE HEAD
    input  logic              take_i,        // head write-line taken this cycle
    input  logic [WrEntW-1:0] entry_i,
    output logic              pair_ready_o,  // both beats of the head write-line are buffered
    output logic              pair_err_o,    // one of them failed its parity check

    // WRITE DATA
    output logic          wdata_valid_o,
    output ckb_hn_wbeat_t wdata_o,

    // FAULT EVENTS
    output logic hdr_err_o,
    output logic data_err_o,
    output logic proto_err_o,
    output logic buf_err_o
);

  // PIN AND CHECK STAGES
  logic                        arrive;
  logic                        drop;
  logic                        take_beat;
  logic                        nocrd_q;
  logic                        chk_valid;
  logic         [ DatBits-1:0] chk_data;
  logic                        chk_hdr_err;
  logic                        chk_data_err;
  logic                        store;
  // Beats pair by order, so only the beat bit of the header is kept. The header parity ends at
  // the check.
  // verilator lint_off UNUSEDSIGNAL
  logic         [DatBytes-1:0] chk_par;
  ckb_dat_hdr_t                chk_hdr;
  // verilator lint_on UNUSEDSIGNAL

  ckb_hn_port_rx #(
      .Bytes  (DatBytes),
      .HdrMask(DatHdrMask)
  ) u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (dati_valid_i),
      .data_i    ({dati_hdr_i, dati_data_i}),
      .par_i     ({dati_hpar_i, dati_dpar_i}),
      .accept_i  (up_i),
      .up_i      (up_i),
      .flip_i    (inj_en_i ? flip_i : '0),
      .arrive_o  (arrive),
      // verilator lint_off PINCONNECTEMPTY
      .pin_data_o(),
      // verilator lint_on PINCONNECTEMPTY
      .take_i    (take_beat),
      .valid_o   (chk_valid),
      .data_o    (chk_data),
      .par_o     (chk_par),
      .hdr_err_o (chk_hdr_err),
      .data_err_o(chk_data_err)
  );

  assign take_beat  = arrive && !drop;
  assign inj_fire_o = inj_en_i && take_beat;
  assign chk_hdr    = chk_data[HalfW+:DatHdrW];
  assign store      = chk_valid && up_i && !chk_hdr_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nocrd_q <= 1'b0;
    end else begin
      nocrd_q <= arrive && drop;
    end
  end

  // PAIRING
  // Beats pair with write-lines in arrival order, two to a pair slot, placed by their beat bit.
  // A pair whose two beats carry the same beat bit is marked bad like a parity error.
  logic [PairW-1:0] wr_pair_q;
  logic half_q;
  logic half_beat_q;
  logic half_err_q;
  logic [DatInPairs-1:0] full_q, full_d;
  logic [DatInPairs-1:0] err_q, err_d;
  logic [DatInCrd-1:0] beat_perr_q;
  logic [PairW-1:0] rd_pair_q, rd_pair_d;
  logic head_full_q;
  logic head_err_q;
  logic take_q;
  logic take2_q;

  always_comb begin
    full_d    = full_q;
    err_d     = err_q;
    rd_pair_d = rd_pair_q;
    if (take_i) begin
      full_d[rd_pair_q] = 1'b0;
      rd_pair_d = rd_pair_q + 1'b1;
    end
    if (store && half_q) begin
      full_d[wr_pair_q] = 1'b1;
      err_d[wr_pair_q]  = half_err_q || chk_data_err || (chk_hdr.beat == half_beat_q);
    end
    if (!up_i) begin
      full_d    = '0;
      rd_pair_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pair_q   <= '0;
      half_q      <= 1'b0;
      half_beat_q <= 1'b0;
      half_err_q  <= 1'b0;
      full_q      <= '0;
      err_q       <= '0;
      beat_perr_q <= '0;
      rd_pair_q   <= '0;
      head_full_q <= 1'b0;
      head_err_q  <= 1'b0;
    end else begin
      full_q      <= full_d;
      err_q       <= err_d;
      rd_pair_q   <= rd_pair_d;
      head_full_q <= full_d[rd_pair_d];
      head_err_q  <= err_d[rd_pair_d];
      if (!up_i) begin
        wr_pair_q <= '0;
        half_q    <= 1'b0;
      end else if (store) begin
        beat_perr_q[{wr_pair_q, chk_hdr.beat}] <= chk_data_err;
        if (!half_q) begin
          half_q      <= 1'b1;
          half_beat_q <= chk_hdr.beat;
          half_err_q  <= chk_data_err;
        end else begin
          half_q    <= 1'b0;
          wr_pair_q <= wr_pair_q + 1'b1;
        end
      end
    end
  end

  // The read port serves beat 1 of a taken write-line in the cycle after the take, so the next
  // write-line is offered one cycle later.
  assign pair_ready_o = head_full_q && !take_q;
  assign pair_err_o   = head_err_q;

  // BEAT BUFFER
  logic                  rd_en;
  logic [     SlotW-1:0] rd_addr;
  // The RAM rows are padded to whole macro columns.
  // verilator lint_off UNUSEDSIGNAL
  logic [DatBufRowW-1:0] rd_data;
  // verilator lint_on UNUSEDSIGNAL
  logic [     PairW-1:0] slot_q;
  logic [    WrEntW-1:0] entry_q;
  logic [    WrEntW-1:0] entry2_q;
  logic                  rd_perr_q;

  // Beat 0 of the head is read every cycle the head is complete, so its data is there the cycle
  // after the take without the scheduler's ready on the RAM's read enable.
  assign rd_en   = take_q || head_full_q;
  assign rd_addr = take_q ? {slot_q, 1'b1} : {rd_pair_q, 1'b0};

  ckb_ram_1r1w #(
      .Depth(DatInCrd),
      .Width(DatBufRowW)
  ) u_buf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (store),
      .wr_addr_i({wr_pair_q, chk_hdr.beat}),
      .wr_data_i(DatBufRowW'({chk_par[HalfBytes-1:0], chk_data[HalfW-1:0]})),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q    <= 1'b0;
      take2_q   <= 1'b0;
      rd_perr_q <= 1'b0;
    end else begin
      take_q  <= take_i;
      take2_q <= take_q;
      if (rd_en) begin
        rd_perr_q <= beat_perr_q[rd_addr];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      slot_q  <= rd_pair_q;
      entry_q <= entry_i;
    end
    entry2_q <= entry_q;
  end

  // WRITE DATA
  logic read_used;
  logic [BeatW-1:0] beat_flip;
  logic wdata_valid_q;
  ckb_hn_wbeat_t wdata_q;
  logic known_bad_q;  // beat arrived with a data parity error, not checked again
  logic [HalfBytes-1:0] byte_err;
  logic buf_err_q;

  assign read_used      = take_q || take2_q;
  assign beat_flip      = (buf_inj_en_i && read_used) ? buf_flip_i : '0;
  assign buf_inj_fire_o = buf_inj_en_i && read_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_valid_q <= 1'b0;
    end else begin
      wdata_valid_q <= read_used;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_used) begin
      wdata_q.entry <= take_q ? entry_q : entry2_q;
      wdata_q.beat  <= !take_q;
      wdata_q.data  <= rd_data[HalfW-1:0] ^ beat_flip[HalfW-1:0];
      wdata_q.dpar  <= rd_data[HalfW+:HalfBytes] ^ beat_flip[HalfW+:HalfBytes];
      known_bad_q   <= rd_perr_q;
    end
  end

  assign wdata_valid_o = wdata_valid_q;
  assign wdata_o       = wdata_q;

  // BUFFER CHECK
  always_comb begin
    for (int unsigned i = 0; i < HalfBytes; i++) begin
      byte_err[i] = !(^{wdata_q.data[8*i+:8], wdata_q.dpar[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_err_q <= 1'b0;
    end else begin
      buf_err_q <= wdata_valid_q && !known_bad_q && (byte_err != '0);
    end
  end

  // CREDITS
  // A beat with a header parity error is not stored and returns no credit, because the link goes
  // down.
  logic free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= wdata_valid_q;
    end
  end

  ckb_hn_port_crd_in #(
      .Depth(DatInCrd),
      .FreeW(1)
  ) u_crd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .up_i    (up_i),
      .live_i  (live_i),
      .arrive_i(arrive),
      .drop_o  (drop),
      .free_i  (free_q),
      .crd_o   (dati_crd_o)
  );

  // FAULT EVENTS
  assign hdr_err_o   = chk_valid && up_i && chk_hdr_err;
  assign data_err_o  = store && chk_data_err;
  assign proto_err_o = nocrd_q;
  assign buf_err_o   = buf_err_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_pairs_pow2, DatInPairs == (1 << PairW))
  `CKB_ASSERT(a_take_complete, take_i |-> pair_ready_o && up_i)
  `CKB_ASSERT(a_takes_apart, take_i |=> !take_i)
  `CKB_ASSERT(a_store_free_pair, (store && half_q) |-> !full_q[wr_pair_q])
  `CKB_ASSERT(a_head_full_tracks, up_i |-> (head_full_q == full_q[rd_pair_q]))
  `CKB_ASSERT(a_beats_in_order, wdata_valid_q && !wdata_q.beat |=> wdata_valid_q && wdata_q.beat)
  `CKB_ASSERT(a_one_read, !(take_q && take2_q))
  `CKB_COVER(c_pair_err, take_i && pair_err_o)
  `CKB_COVER(c_beat_order_swapped, store && !half_q && chk_hdr.beat)
  `CKB_COVER(c_buffer_full, up_i && (full_q == '1))
  `CKB_COVER(c_back_to_back_pairs, take_i ##2 take_i)

endmodule
