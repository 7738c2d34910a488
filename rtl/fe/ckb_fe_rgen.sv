// Read burst split into line pieces.
module ckb_fe_rgen
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned PortIdx = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // CHECKED AR
    input  logic       ar_valid_i,
    output logic       ar_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // reads count no lines
    input  ckb_fe_ax_t ar_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PIECES
    output logic       rline_valid_o,
    input  logic       rline_ready_i,
    output ckb_rline_t rline_o
);

  localparam int unsigned RemW = AxiLenW + 1;  // 1 to 256 beats

  logic active_q, first_q;
  logic [PageOffW-1:0] cur_q, wmask_q;
  logic [LineOffW-1:0] start_q;  // byte address of the first beat
  logic [RemW-1:0] rem_q;
  logic [2:0] size_q;
  ckb_burst_e burst_q;
  ckb_fe_act_e act_q;
  ckb_resp_e resp_q;
  logic [AxiIdW-1:0] id_q;
  logic [WinBaseW-1:0] page_q;
  logic [AddrBytes-1:0] pbase_q;

  logic slot_ready;
  logic emit, load, last;
  logic one_piece;  // FIXED and not performed: pieces of up to 64 beats at the start address
  logic [LineOffW:0] blk_mask, room_bytes;
  logic [LineOffW:0] room_beats;
  logic [RemW:0] rem_left;
  logic [6:0] nbeats;
  logic [PageOffW-1:0] next_line, next;
  ckb_rline_t piece;

  // PIECE SIZE
  assign one_piece = (burst_q == AXI_BURST_FIXED) || (act_q != ACT_DO);
  assign blk_mask = ((burst_q == AXI_BURST_WRAP) && !wmask_q[LineOffW]) ?
      {1'b0, wmask_q[LineOffW-1:0]} : 7'h3F;
  assign room_bytes = blk_mask - {1'b0, cur_q[LineOffW-1:0] & blk_mask[LineOffW-1:0]} + 1'b1;
  assign room_beats = one_piece ? 7'd64 : (room_bytes >> size_q);
  assign rem_left = {1'b0, rem_q} - {3'b0, room_beats};
  assign last = rem_left[RemW] || (rem_left == '0);
  assign nbeats = last ? 7'(rem_q) : room_beats;

  // NEXT PIECE START
  assign next_line = {cur_q[PageOffW-1:LineOffW] + 1'b1, {LineOffW{1'b0}}};

  always_comb begin
    if (one_piece) begin
      next = cur_q;
    end else if (burst_q != AXI_BURST_WRAP) begin
      next = next_line;
    end else if (!wmask_q[LineOffW]) begin
      next = cur_q & ~wmask_q;
    end else begin
      next = (cur_q & ~wmask_q) | (next_line & wmask_q);
    end
  end

  // WALK
  assign emit = active_q && slot_ready;
  assign load = ar_valid_i && ar_ready_o;
  assign ar_ready_o = !active_q || (emit && last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (load) begin
      active_q <= (ar_i.act != ACT_MUTE);
      first_q  <= 1'b1;
    end else if (emit) begin
      active_q <= !last;
      first_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_q <= ar_i.addr[PageOffW-1:0] & ~size_mask(ar_i.size);
      start_q <= ar_i.addr[LineOffW-1:0];
      wmask_q <= wrap_mask(ar_i.size, ar_i.len);
      rem_q <= ar_i.count_beats;
      size_q <= ar_i.size;
      burst_q <= ar_i.burst;
      act_q <= ar_i.act;
      resp_q <= ar_i.resp;
      id_q <= ar_i.id;
      page_q <= ar_i.addr[AddrW-1:PageOffW];
      pbase_q <= {
        ar_i.apar[AddrBytes-1:2],
        ar_i.apar[1] ^ (^ar_i.addr[11:8]),
        ar_i.apar[0] ^ (^ar_i.addr[7:0])
      };
    end else if (emit) begin
      cur_q <= next;
      rem_q <= RemW'(rem_left);
    end
  end

  // PIECE
  always_comb begin
    piece = '{
        err: (act_q != ACT_DO),
        resp: (act_q == ACT_DO) ? AXI_RESP_OKAY : resp_q,
        first: first_q,
        last: last,
        port: PortW'(PortIdx),
        id: id_q,
        laddr: {page_q, cur_q[PageOffW-1:LineOffW]},
        apar: {pbase_q[AddrBytes-1:2], pbase_q[1] ^ (^cur_q[11:8]), pbase_q[0] ^ (^cur_q[7:6])},
        offset: (first_q || one_piece) ? start_q : cur_q[LineOffW-1:0],
        size: size_q,
        nbeats: nbeats,
        fixed: (burst_q == AXI_BURST_FIXED)
    };
  end

  ckb_skid #(
      .Width($bits(ckb_rline_t))
  ) u_piece_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (slot_ready),
      .in_data_i  (piece),
      .out_valid_o(rline_valid_o),
      .out_ready_i(rline_ready_i),
      .out_data_o (rline_o)
  );

  `include "ckb_assert.svh"
  `CKB_ASSERT_HANDSHAKE(a_rline, rline_valid_o, rline_ready_i, rline_o)
  `CKB_ASSERT(a_piece_beats, rline_valid_o |-> (rline_o.nbeats != '0) && (rline_o.nbeats <= 7'd64))

endmodule
