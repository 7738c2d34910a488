// Types shared by the write engine and its ordering tracker.
package ckb_wr_pkg;
  import ckb_pkg::*;

  typedef enum logic [2:0] {
    TRK_IDLE = 3'd0,
    TRK_WAIT = 3'd1,  // an older tracker of the same line has not finished
    TRK_REQ  = 3'd2,  // get-ownership to be sent
    TRK_ACQ  = 3'd3,  // get-ownership sent, grant outstanding
    TRK_OWN  = 3'd4,
    TRK_PIPE = 3'd5,  // in the commit pipeline
    TRK_PARK = 3'd6,  // forced flush with a grant outstanding
    TRK_DEAD = 3'd7   // ends without any message
  } ckb_trk_e;

  typedef enum logic [1:0] {
    OPK_WRITE  = 2'd0,  // write-line, or release when the data or domain fails
    OPK_REL    = 2'd1,  // release, tracker ends unwritten
    OPK_RETRY  = 2'd2,  // release, tracker requests again
    OPK_SILENT = 2'd3   // tracker ends unwritten without a message
  } ckb_opk_e;

  typedef struct packed {
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
    logic [WrSlotW-1:0] slot;
    logic [DomW-1:0] domain;
    logic [SeqW-1:0] tag;  // line number in its domain at allocation
    logic ordered;
  } ckb_trk_info_t;

  // Entry outcome for the write burst table
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [PortW-1:0] port;
    logic [AxiIdW-1:0] id;
    logic [WrSlotW-1:0] slot;
    logic open_line;  // one more line of this slot is held by a tracker
    logic err;
    logic decerr;
    logic merge_old;  // the older slot now completes with the merged line
    logic [WrSlotW-1:0] old_slot;
    logic [DomW-1:0] domain;
    logic [SeqW-1:0] tag;
  } ckb_slot_evt_t;

  // A line leaves its tracker, written or not
  typedef struct packed {
    logic valid;
    logic written;
    logic [WrSlotW-1:0] slot;
    logic [DomW-1:0] domain;
    logic [SeqW-1:0] tag;
    logic [SeqW-1:0] seq;  // sequence number of the write-line
  } ckb_line_end_t;

  // Line tags of one domain are compared within half their range
  function automatic logic tag_older(input logic [SeqW-1:0] tag, input logic [SeqW-1:0] ref_tag);
    logic [SeqW-1:0] diff;
    diff = ref_tag - tag;
    return (diff != '0) && !diff[SeqW-1];
  endfunction

  // Buffer row: mask, lane parity, data
  localparam int unsigned RowDataLsb = 0;
  localparam int unsigned RowParLsb = HalfW;
  localparam int unsigned RowMaskLsb = HalfW + HalfBytes;

endpackage
