// R output stage of one port: row hold, parity check and output queue with issue credits.
module ckb_rd_out
  import ckb_pkg::*;
#(
    parameter int unsigned Depth = 5,
    localparam int unsigned RowW = HalfW + HalfBytes,
    localparam int unsigned RowBitW = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // BEAT IN
    output logic                    credit_o,    // room for one more beat
    input  logic                    issue_i,
    input  logic                    read_i,      // the beat read a new row
    input  logic                    flip_i,      // injected flip on this beat
    input  logic      [RowBitW-1:0] flip_bit_i,  // held from the issue on
    input  logic      [   TrkW-1:0] trk_i,
    input  logic      [ AxiIdW-1:0] id_i,
    input  ckb_resp_e               resp_i,
    input  logic                    zero_i,
    input  logic                    last_i,
    input  logic                    end_i,       // last beat of its piece
    input  logic                    upper_i,
    input  logic      [RdSlotW-1:0] slot_i,
    input  logic      [   RowW-1:0] row_i,       // reorder buffer data, the cycle after a read

    // R
    output logic                      r_valid_o,
    input  logic                      r_ready_i,
    output logic      [   AxiIdW-1:0] r_id_o,
    output logic      [    HalfW-1:0] r_data_o,
    output logic      [HalfBytes-1:0] r_par_o,
    output ckb_resp_e                 r_resp_o,
    output logic                      r_last_o,
    output logic                      r_upper_o,
    output logic                      r_end_o,

    // STATUS
    output logic               release_o,       // last beat of a burst left
    output logic [RdSlotW-1:0] release_slot_o,
    output logic               bad_o,           // row failed its parity check
    output logic [   TrkW-1:0] bad_trk_o
);

  `include "ckb_assert.svh"

  localparam int unsigned CreditW = $clog2(Depth + 1);

  typedef struct packed {
    logic [TrkW-1:0]    trk;
    logic [AxiIdW-1:0]  id;
    ckb_resp_e          resp;
    logic               zero;
    logic               last;
    logic               piece_end;
    logic               upper;
    logic [RdSlotW-1:0] slot;
  } info_t;

  typedef struct packed {
    logic [HalfW-1:0]     data;
    logic [HalfBytes-1:0] par;
    logic [AxiIdW-1:0]    id;
    ckb_resp_e            resp;
    logic                 last;
    logic                 piece_end;
    logic                 upper;
    logic [RdSlotW-1:0]   slot;
  } out_beat_t;

  // CREDITS
  // Credits count the queue entries not yet promised to a beat in the pipeline.
  logic [CreditW-1:0] credit_q;
  logic               pop;

  assign credit_o = (credit_q != '0);
  assign pop = r_valid_o && r_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(Depth);
    end else if (issue_i && !pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (pop && !issue_i) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // PIPELINE
  info_t                     info;
  logic                      s1_valid_q;
  logic                      s1_read_q;
  logic                      s1_flip_q;
  info_t                     s1_info_q;
  logic                      s2_valid_q;
  logic                      s2_flip_q;
  info_t                     s2_info_q;
  logic      [     RowW-1:0] s2_row_q;  // also holds the row for the next beats
  logic      [     RowW-1:0] s2_row;
  logic      [    HalfW-1:0] s2_data;
  logic      [HalfBytes-1:0] s2_par;
  logic      [HalfBytes-1:0] flip_byte;
  logic      [HalfBytes-1:0] s2_mismatch;
  logic                      s2_bad;
  out_beat_t                 s2_out;

  assign info = '{
          trk: trk_i,
          id: id_i,
          resp: resp_i,
          zero: zero_i,
          last: last_i,
          piece_end: end_i,
          upper: upper_i,
          slot: slot_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Pipeline payload carries no reset
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      s1_info_q <= info;
      s1_read_q <= read_i;
      s1_flip_q <= flip_i;
    end
    if (s1_valid_q) begin
      s2_info_q <= s1_info_q;
      s2_flip_q <= s1_flip_q;
    end
    if (s1_valid_q && s1_read_q) begin
      s2_row_q <= row_i;
    end
  end

  // The injected flip acts on this beat alone, so the held row stays as stored.
  always_comb begin
    s2_row = s2_row_q;
    if (s2_flip_q && (flip_bit_i < RowBitW'(RowW))) begin
      s2_row[flip_bit_i] = ~s2_row_q[flip_bit_i];
    end
  end

  assign s2_data = s2_info_q.zero ? '0 : s2_row[HalfW-1:0];
  assign s2_par = s2_info_q.zero ? '1 : s2_row[HalfW+:HalfBytes];

  // Rows that arrived with bad parity or an error status are already SLVERR and logged at ingress.
  // The check runs on the stored row, and a flip inverts the result of its own byte. The byte is
  // decoded from the held bit number, so the flip of the data stays off the path to the check.
  always_comb begin
    flip_byte = '0;
    if (flip_bit_i < RowBitW'(HalfW)) begin
      flip_byte[flip_bit_i[RowBitW-2:3]] = 1'b1;
    end else if (flip_bit_i < RowBitW'(RowW)) begin
      flip_byte[flip_bit_i[4:0]] = 1'b1;
    end
  end

  assign s2_mismatch = odd_par_flit(s2_row_q[HalfW-1:0]) ^ s2_row_q[HalfW+:HalfBytes] ^
      (s2_flip_q ? flip_byte : '0);
  assign s2_bad = !s2_info_q.zero && (s2_info_q.resp == AXI_RESP_OKAY) && (s2_mismatch != '0);
  assign bad_o = s2_valid_q && s2_bad;
  assign bad_trk_o = s2_info_q.trk;

  always_comb begin
    s2_out.data  = s2_data;
    s2_out.par   = s2_par;
    s2_out.id    = s2_info_q.id;
    s2_out.resp  = s2_bad ? AXI_RESP_SLVERR : s2_info_q.resp;
    s2_out.last  = s2_info_q.last;
    s2_out.piece_end = s2_info_q.piece_end;
    s2_out.upper = s2_info_q.upper;
    s2_out.slot  = s2_info_q.slot;
  end

  // OUTPUT QUEUE
  out_beat_t out_beat;
  logic      push_ready;

  // Occupancy output unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(s2_valid_q),
      .push_ready_o(push_ready),
      .push_data_i (s2_out),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (out_beat),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign r_id_o = out_beat.id;
  assign r_data_o = out_beat.data;
  assign r_par_o = out_beat.par;
  assign r_resp_o = out_beat.resp;
  assign r_last_o = out_beat.last;
  assign r_upper_o = out_beat.upper;
  assign r_end_o = out_beat.piece_end;
  assign release_o = pop && out_beat.last;
  assign release_slot_o = out_beat.slot;

  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_credit, issue_i |-> credit_o)
  `CKB_ASSERT(a_room, s2_valid_q |-> push_ready)
  `CKB_ASSERT(a_row_held, issue_i && !zero_i && !read_i && s1_valid_q |-> s1_info_q.trk == trk_i)
  `CKB_ASSERT_HANDSHAKE(a_r, r_valid_o, r_ready_i, out_beat)
  `CKB_ASSERT(a_bad_row, s2_valid_q |-> s2_bad == (!s2_info_q.zero &&
              (s2_info_q.resp == AXI_RESP_OKAY) && (odd_par_flit(s2_data) != s2_par)))
  `CKB_COVER(c_bad, bad_o)
  // verilator lint_on SYNCASYNCNET

endmodule
