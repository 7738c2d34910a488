// Agent port link states, queue entries and fault sources.
package ckb_hn_port_pkg;

  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  // LINK
  typedef enum logic [1:0] {
    HN_LINK_IDLE = 2'd0,  // after reset, no link-down work owed
    HN_LINK_UP   = 2'd1,
    HN_LINK_DOWN = 2'd2   // from the drop until the acknowledge rises again
  } ckb_hn_link_e;

  // The other units see the drop one or two cycles late, so their done level is read only from
  // this many cycles into the drop.
  localparam int unsigned DownSettle = 4;
  localparam int unsigned DownSettleW = 3;

  // QUEUES
  localparam int unsigned AcqDepth = 16;
  localparam int unsigned RelDepth = 16;
  localparam int unsigned LockDepth = 32;
  localparam int unsigned OutDepth = 2;  // each RSP source, and half the SNP queue
  localparam int unsigned DatInPairs = DatInCrd / MemBeats;
  localparam int unsigned PairW = $clog2(DatInPairs);
  localparam int unsigned SlotW = PairW + 1;

  typedef struct packed {
    ckb_hn_kind_e kind;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
  } ckb_hn_port_acq_t;

  typedef struct packed {
    logic                 wr_line;  // write-line, else release
    logic [TxnW-1:0]      txn;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
    logic [LineBytes-1:0] mask;
    logic                 ordered;
    logic [DomW-1:0]      domain;
    logic [SeqW-1:0]      seq;
  } ckb_hn_port_rel_t;

  typedef struct packed {
    logic unlock;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
  } ckb_hn_port_lock_t;

  // DAT FLITS
  // Injection counts data, data parity, header, then header parity.
  localparam int unsigned DatBytes = HalfBytes + DatHdrBytes;
  localparam int unsigned DatBits = 8 * DatBytes;
  localparam int unsigned DatInjW = DatBits + DatBytes;
  localparam int unsigned FlitInjW = FlitW + FlitBytes;
  localparam int unsigned BeatW = HalfW + HalfBytes;  // a buffered beat, data and parity
  localparam int unsigned DatBufRowW = 320;  // five macro columns
  localparam logic [DatBytes-1:0] DatHdrMask = {{DatHdrBytes{1'b1}}, {HalfBytes{1'b0}}};

  // FAULT SOURCES
  typedef enum logic [2:0] {
    PFS_REQ_HDR  = 3'd0,
    PFS_SRSP_HDR = 3'd1,
    PFS_DATI_HDR = 3'd2,
    PFS_DATI_DAT = 3'd3,
    PFS_PROTOCOL = 3'd4,
    PFS_BUFFER   = 3'd5,
    PFS_EGRESS   = 3'd6
  } ckb_hn_port_fsrc_e;

  localparam int unsigned NumPortFaults = 7;

  function automatic ckb_hn_fault_e port_fault_code(input ckb_hn_port_fsrc_e source);
    unique case (source)
      PFS_REQ_HDR:  return HFC_REQ_HDR_PAR;
      PFS_SRSP_HDR: return HFC_SRSP_HDR_PAR;
      PFS_DATI_HDR: return HFC_DATI_HDR_PAR;
      PFS_DATI_DAT: return HFC_DATI_DATA_PAR;
      PFS_PROTOCOL: return HFC_NO_CREDIT;
      PFS_BUFFER:   return HFC_BUF_PAR;
      PFS_EGRESS:   return HFC_EGR_PAR;
      default:      return HFC_NONE;
    endcase
  endfunction

  // Moves a DAT flip from the injection order to the order of the pin registers, which keep
  // {header parity, data parity} above {header, data}.
  function automatic logic [DatInjW-1:0] dat_flip_order(input logic [DatInjW-1:0] flip);
    return {
      flip[HalfW+HalfBytes+DatHdrW+:DatHdrBytes],
      flip[HalfW+:HalfBytes],
      flip[HalfW+HalfBytes+:DatHdrW],
      flip[0+:HalfW]
    };
  endfunction

endpackage
