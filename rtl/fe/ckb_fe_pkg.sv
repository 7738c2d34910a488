// Types and helpers shared by the front-end submodules.
package ckb_fe_pkg;

  import ckb_pkg::*;

  localparam int unsigned PageOffW = 12;  // an AXI burst stays inside one 4 KiB page
  localparam int unsigned WBeatCntW = 10;  // owed beats of a port, 0 to 512
  localparam int unsigned FlowBeatMax = 512;  // owed W or R beats per port
  localparam int unsigned LineCntW = 8;  // lines waiting for W data, 0 to 192
  localparam int unsigned BurstBeatW = 9;  // beats of one burst, 1 to 256

  // What the front end does with an accepted burst
  typedef enum logic [1:0] {
    ACT_DO   = 2'd0,  // performed through the engines
    ACT_SKIP = 2'd1,  // not performed, answered with resp
    ACT_MUTE = 2'd2   // corrupted ID or shape, never answered
  } ckb_fe_act_e;

  // Checked and translated AW or AR
  typedef struct packed {
    ckb_fe_act_e act;
    ckb_resp_e resp;
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0] addr;  // translated, as received below bit 12
    logic [AddrBytes-1:0] apar;  // carried from the pins, adjusted for translation
    logic [AxiLenW-1:0] len;
    logic [2:0] size;  // clamped to the bus width
    ckb_burst_e burst;  // reserved codes and bad WRAP lengths walk as INCR
    logic [BurstBeatW-1:0] count_beats;  // as counted at the pins
    logic [LineCntW-1:0] count_lines;
  } ckb_fe_ax_t;

  // Registered window with its compare mask over address bits 39:12
  typedef struct packed {
    logic en;
    logic [WinBaseW-1:0] mask;
    logic [WinBaseW-1:0] base;
    logic [WinBaseW-1:0] target;
  } ckb_fe_win_t;

  // Place of one W beat in its line
  typedef struct packed {
    ckb_fe_act_e act;
    ckb_resp_e resp;
    logic [AxiIdW-1:0] id;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;  // of {laddr, 6'b0}
    logic [1:0] part;  // bus-wide part of the line
    logic close;  // last beat of a line piece
    logic last;  // last beat of the burst
    logic [BurstBeatW-1:0] retire_beats;  // owed counts released when this place is taken
    logic [LineCntW-1:0] retire_lines;
  } ckb_fe_beat_t;

  // Walked burst shape: a WRAP length other than 2, 4, 8 or 16 beats walks as INCR
  function automatic ckb_burst_e walk_burst(input logic [1:0] burst, input logic [7:0] len);
    logic wrap_len_ok;
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    if (burst == AXI_BURST_FIXED) begin
      return AXI_BURST_FIXED;
    end
    if (burst == AXI_BURST_WRAP && wrap_len_ok) begin
      return AXI_BURST_WRAP;
    end
    return AXI_BURST_INCR;
  endfunction

  function automatic logic [2:0] walk_size(input logic [2:0] size, input logic [2:0] bus_log2);
    return (size > bus_log2) ? bus_log2 : size;
  endfunction

  function automatic logic [PageOffW-1:0] size_mask(input logic [2:0] size);
    return PageOffW'((12'd1 << size) - 12'd1);
  endfunction

  // Bytes covered by a WRAP burst, minus one
  function automatic logic [PageOffW-1:0] wrap_mask(input logic [2:0] size, input logic [7:0] len);
    return PageOffW'((({4'd0, len} + 12'd1) << size) - 12'd1);
  endfunction

  // Line pieces of a write burst minus one, matching the beat walk of the W generator
  function automatic logic [LineCntW-1:0] line_pieces_m1(
      input logic [PageOffW-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input ckb_burst_e burst);
    logic [PageOffW-1:0] start;
    logic [PageOffW-1:0] wmask;
    logic [14:0] reach;
    start = addr & ~size_mask(size);
    wmask = wrap_mask(size, len);
    reach = 15'(start[LineOffW-1:0]) + (15'(len) << size);
    unique case (burst)
      AXI_BURST_FIXED: return '0;
      AXI_BURST_WRAP: begin
        if (wmask[LineOffW]) begin
          return LineCntW'(wmask[PageOffW-1:LineOffW]) + LineCntW'(start[LineOffW-1:0] != '0);
        end
        return LineCntW'((start & wmask) != '0);
      end
      default: return LineCntW'(reach >> LineOffW);
    endcase
  endfunction

  // Odd parity check of one byte and its parity bit
  function automatic logic par_bad(input logic [7:0] value, input logic parity);
    return ~(^{value, parity});
  endfunction

endpackage
