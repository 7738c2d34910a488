// R beat generator of one port: picks ready pieces and walks their beat addresses.
module ckb_rd_gen
  import ckb_pkg::*;
#(
    parameter int unsigned NumTrk = NumRdTrk
) (
    input logic clk_i,
    input logic rst_ni,

    // PIECE SELECTION
    input  logic       [ NumTrk-1:0] cand_i,
    output logic       [ NumTrk-1:0] sel_o,            // picked piece, one-hot or none
    input  ckb_rline_t               piece_i[NumTrk],
    input  logic       [RdSlotW-1:0] slot_i [NumTrk],
    input  logic       [ NumTrk-1:0] zero_i,
    input  ckb_resp_e                resp_i [NumTrk],

    // BEATS
    output logic                     beat_valid_o,
    output logic                     beat_read_o,   // needs a reorder buffer read
    input  logic                     beat_issue_i,
    output logic      [    TrkW-1:0] beat_trk_o,
    output logic      [BufAddrW-1:0] beat_row_o,
    output logic                     beat_upper_o,
    output logic                     beat_last_o,
    output logic                     beat_end_o,    // last beat of the piece
    output logic      [  AxiIdW-1:0] beat_id_o,
    output ckb_resp_e                beat_resp_o,
    output logic                     beat_zero_o,
    output logic      [ RdSlotW-1:0] beat_slot_o,

    // TRACKER FREE
    output logic            done_o,
    output logic [TrkW-1:0] done_trk_o
);

  localparam int unsigned StageDepth = 2;
  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;

  // SELECTION
  logic [TrkIdxW-1:0] gnt_idx;
  logic               gnt_valid;
  logic [ NumTrk-1:0] gnt;
  logic               pick;
  logic               stage_ready;
  logic               stage_valid;
  logic [   TrkW-1:0] stage_trk;
  logic               stage_pop;

  ckb_rd_pick #(
      .N(NumTrk)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cand_i),
      .advance_i  (pick),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign pick  = gnt_valid && stage_ready;
  assign sel_o = pick ? gnt : '0;

  // Two staged pieces let one-beat pieces go out every cycle with a registered selection.
  // Occupancy output unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width(TrkW),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pick),
      .push_ready_o(stage_ready),
      .push_data_i (TrkW'(gnt_idx)),
      .pop_valid_o (stage_valid),
      .pop_ready_i (stage_pop),
      .pop_data_o  (stage_trk),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // CURRENT PIECE
  logic                      cur_valid_q;
  logic       [    TrkW-1:0] cur_trk_q;
  logic       [  AxiIdW-1:0] cur_id_q;
  ckb_resp_e                 cur_resp_q;
  logic                      cur_zero_q;
  logic                      cur_burst_last_q;
  logic                      cur_fixed_q;
  logic       [         2:0] cur_size_q;
  logic       [ RdSlotW-1:0] cur_slot_q;
  logic       [LineOffW-1:0] addr_q;
  logic       [         6:0] left_q;
  logic                      row_held_q;  // a row of this piece was read
  logic                      row_held_upper_q;
  logic                      final_beat;
  logic                      load;
  logic       [LineOffW-1:0] addr_aligned;
  logic       [LineOffW-1:0] addr_next;
  // The address and error fields stay in the tracker table
  // verilator lint_off UNUSEDSIGNAL
  ckb_rline_t                stage_piece;
  // verilator lint_on UNUSEDSIGNAL

  assign final_beat = (left_q == 7'd1);
  assign load = stage_valid && (!cur_valid_q || (beat_issue_i && final_beat));
  assign stage_pop = load;
  assign stage_piece = piece_i[stage_trk];

  assign addr_aligned = addr_q & ~((LineOffW'(1) << cur_size_q) - 1'b1);
  assign addr_next = cur_fixed_q ? addr_q : addr_aligned + (LineOffW'(1) << cur_size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      left_q <= '0;
      row_held_q <= 1'b0;
      row_held_upper_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
      left_q <= stage_piece.nbeats;
      row_held_q <= 1'b0;
    end else if (beat_issue_i) begin
      cur_valid_q <= !final_beat;
      left_q <= left_q - 1'b1;
      row_held_q <= !cur_zero_q;
      row_held_upper_q <= addr_q[LineOffW-1];
    end
  end

  // Beat fields carry no reset
  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_trk_q <= stage_trk;
      cur_id_q <= stage_piece.id;
      cur_resp_q <= resp_i[stage_trk];
      cur_zero_q <= zero_i[stage_trk];
      cur_burst_last_q <= stage_piece.last;
      cur_fixed_q <= stage_piece.fixed;
      cur_size_q <= stage_piece.size;
      cur_slot_q <= slot_i[stage_trk];
      addr_q <= stage_piece.offset;
    end else if (beat_issue_i) begin
      addr_q <= addr_next;
    end
  end

  // BEAT OUT
  assign beat_valid_o = cur_valid_q;
  assign beat_read_o = !cur_zero_q && !(row_held_q && (row_held_upper_q == addr_q[LineOffW-1]));
  assign beat_trk_o = cur_trk_q;
  assign beat_row_o = {cur_trk_q, addr_q[LineOffW-1]};
  assign beat_upper_o = addr_q[LineOffW-2];
  assign beat_last_o = cur_burst_last_q && final_beat;
  assign beat_end_o = final_beat;
  assign beat_id_o = cur_id_q;
  assign beat_resp_o = cur_resp_q;
  assign beat_zero_o = cur_zero_q;
  assign beat_slot_o = cur_slot_q;

  assign done_o = cur_valid_q && beat_issue_i && final_beat;
  assign done_trk_o = cur_trk_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_issue_valid, beat_issue_i |-> cur_valid_q)
  `CKB_ASSERT(a_stage_in_range, stage_valid |-> (stage_trk < TrkW'(NumTrk)))
  `CKB_ASSERT(a_left_nonzero, cur_valid_q |-> (left_q != '0))
  `CKB_ASSERT(a_load_nbeats, load |-> (stage_piece.nbeats != '0) && (stage_piece.nbeats <= 7'd64))
  `CKB_ASSERT_KNOWN(a_beat_known, {beat_valid_o, done_o})

endmodule
