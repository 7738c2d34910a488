// Write burst walk: the place in its line of every W beat.
module ckb_fe_wgen
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned BusLog2 = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // CHECKED AW
    input  logic       aw_valid_i,
    output logic       aw_ready_o,
    input  ckb_fe_ax_t aw_i,
    output logic       busy_o,

    // BEAT PLACES
    output logic         beat_valid_o,
    input  logic         beat_ready_i,
    output ckb_fe_beat_t beat_o
);

  logic active_q;
  logic [PageOffW-1:0] cur_q, wmask_q;
  logic [AxiLenW-1:0] rem_q;
  logic [2:0] size_q;
  ckb_burst_e burst_q;
  ckb_fe_act_e act_q;
  ckb_resp_e resp_q;
  logic [AxiIdW-1:0] id_q;
  logic [WinBaseW-1:0] page_q;
  logic [AddrBytes-1:0] pbase_q;  // address parity with bits 11:6 taken out
  logic [BurstBeatW-1:0] count_beats_q;
  logic [LineCntW-1:0] count_lines_q;

  logic slot_ready;
  logic emit, last, load;
  logic [PageOffW-1:0] step, next_lin, next_wrap, next;
  logic wrapped, close;
  ckb_fe_beat_t beat;

  // WALK
  // A burst with a corrupted control byte takes its W beats up to WLAST under one place, because
  // its LEN cannot be trusted.
  assign emit = active_q && slot_ready;
  assign last = (rem_q == '0) || (act_q == ACT_MUTE);
  assign load = aw_valid_i && aw_ready_o;
  assign aw_ready_o = !active_q || (emit && last);

  assign step = PageOffW'(1) << size_q;
  assign next_lin = cur_q + step;
  assign next_wrap = (cur_q & ~wmask_q) | (next_lin & wmask_q);
  assign wrapped = (next_lin & wmask_q) == '0;

  always_comb begin
    unique case (burst_q)
      AXI_BURST_FIXED: next = cur_q;
      AXI_BURST_WRAP: next = next_wrap;
      default: next = next_lin;
    endcase
  end

  assign close = (act_q == ACT_DO) && (last || ((burst_q != AXI_BURST_FIXED) &&
      ((next[PageOffW-1:LineOffW] != cur_q[PageOffW-1:LineOffW]) ||
       ((burst_q == AXI_BURST_WRAP) && wrapped))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (emit && last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_q <= aw_i.addr[PageOffW-1:0] & ~size_mask(aw_i.size);
      wmask_q <= wrap_mask(aw_i.size, aw_i.len);
      rem_q <= aw_i.len;
      size_q <= aw_i.size;
      burst_q <= aw_i.burst;
      act_q <= aw_i.act;
      resp_q <= aw_i.resp;
      id_q <= aw_i.id;
      page_q <= aw_i.addr[AddrW-1:PageOffW];
      pbase_q <= {
        aw_i.apar[AddrBytes-1:2],
        aw_i.apar[1] ^ (^aw_i.addr[11:8]),
        aw_i.apar[0] ^ (^aw_i.addr[7:0])
      };
      count_beats_q <= aw_i.count_beats;
      count_lines_q <= aw_i.count_lines;
    end else if (emit) begin
      cur_q <= next;
      rem_q <= rem_q - 1'b1;
    end
  end

  assign busy_o = active_q;

  // BEAT PLACE
  // A burst that is not walked line by line returns its counted lines with its last place, and a
  // muted one its counted beats as well.
  always_comb begin
    beat = '{
        act: act_q,
        resp: resp_q,
        id: id_q,
        laddr: {page_q, cur_q[PageOffW-1:LineOffW]},
        apar: {pbase_q[AddrBytes-1:2], pbase_q[1] ^ (^cur_q[11:8]), pbase_q[0] ^ (^cur_q[7:6])},
        part: 2'(cur_q[LineOffW-1:0] >> BusLog2),
        close: close,
        last: last,
        retire_beats: '0,
        retire_lines: '0
    };
    if (act_q != ACT_DO) begin
      beat.retire_lines = count_lines_q;
    end
    if (act_q == ACT_MUTE) begin
      beat.retire_beats = count_beats_q;
    end
  end

  ckb_skid #(
      .Width($bits(ckb_fe_beat_t))
  ) u_beat_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (slot_ready),
      .in_data_i  (beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o)
  );

  `include "ckb_assert.svh"
  `CKB_ASSERT_HANDSHAKE(a_beat, beat_valid_o, beat_ready_i, beat_o)
  `CKB_ASSERT(a_walk_counted,
              load && (aw_i.act == ACT_DO) |-> (aw_i.count_beats == BurstBeatW'(aw_i.len) + 1'b1))

endmodule
