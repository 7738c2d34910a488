// Home node sizes, internal message formats, configuration and fault codes.
package ckb_hn_pkg;

  import ckb_pkg::*;

  // AGENTS
  localparam int unsigned MaxAgents = 16;
  localparam int unsigned AgentW = 4;
  typedef logic [MaxAgents-1:0] ckb_hn_agents_t;  // one bit per agent, above NumAgents zero

  // TRACKERS
  localparam int unsigned NumReqTrk = 32;
  localparam int unsigned ReqTrkW = 5;
  localparam int unsigned NumEvTrk = 4;
  localparam int unsigned EvTrkW = 2;
  localparam int unsigned NumTrk = NumReqTrk + NumEvTrk;  // snoop tags 0..31 request, 32..35 eviction
  localparam int unsigned HnTrkW = 6;
  localparam int unsigned NumWrEnt = 32;
  localparam int unsigned WrEntW = 5;

  // SNOOP FILTER
  localparam int unsigned NumSets = 1024;
  localparam int unsigned SetW = 10;
  localparam int unsigned NumWays = 8;
  localparam int unsigned WayW = 3;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned TagW = LineAddrW - SetW;
  localparam int unsigned WalkMinGap = 8;  // the walk takes at least one slot in this many cycles

  // CREDITS GRANTED TO EACH AGENT
  localparam int unsigned ReqAcqCrd = 16;
  localparam int unsigned ReqRelCrd = 16;
  localparam int unsigned DatInCrd = 32;  // beats
  localparam int unsigned SrspCrd = 16;
  localparam int unsigned LockFifoDepth = ReqAcqCrd + ReqRelCrd;

  // LOCKS
  localparam int unsigned LocksPerAgent = 4;

  // MEMORY PORT
  localparam int unsigned MemIdW = AxiIdW;  // read ID is the request tracker, write ID is 0
  localparam int unsigned MemBeats = 2;

  // REQUEST CLASSES AT THE TRANSACTION TABLE
  typedef enum logic [2:0] {
    KIND_RD_ONCE   = 3'd0,
    KIND_RD_SHARED = 3'd1,
    KIND_GET_OWN   = 3'd2,
    KIND_RD_UNIQUE = 3'd3,
    KIND_WR_LINE   = 3'd4,
    KIND_RELEASE   = 3'd5
  } ckb_hn_kind_e;

  // One admitted REQ flit, reduced to what the home keeps. The address keeps its carried parity.
  typedef struct packed {
    logic [AgentW-1:0] agent;
    ckb_hn_kind_e kind;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;   // odd parity per byte of {laddr, 6'b0}, as received
    logic [LineBytes-1:0] mask;   // write-line
    logic ordered;                // write-line
    logic [DomW-1:0] domain;      // write-line
    logic [SeqW-1:0] seq;         // write-line
    logic data_err;               // write-line whose data or data header failed parity (H10)
    logic range_err;              // outside the served range, or coherent inside the lock window
  } ckb_hn_req_t;

  // Lock and unlock, kept in arrival order per agent
  typedef struct packed {
    logic [AgentW-1:0] agent;
    logic unlock;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
  } ckb_hn_lock_msg_t;

  typedef struct packed {
    logic [AgentW-1:0] agent;
    logic pending;                // 1 PENDING, 0 RETURNED
    logic [TxnW-1:0] tag;         // echoed snoop tag
    logic [LineAddrW-1:0] laddr;
  } ckb_hn_srsp_t;

  // Outbound header messages, built into flits by the agent port
  typedef struct packed {
    logic [TxnW-1:0] tag;
    logic [LineAddrW-1:0] laddr;
  } ckb_hn_snp_t;

  typedef struct packed {
    ckb_op_e op;                  // OP_GRANT, OP_WR_ACK or OP_LOCK_GRANT
    logic err;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic [DomW-1:0] domain;      // write-ack
    logic [SeqW-1:0] seq;         // write-ack
  } ckb_hn_rsp_t;

  // One data beat with its carried parity
  typedef struct packed {
    logic [TxnW-1:0] txn;
    logic err;
    logic beat;
    logic [HalfW-1:0] data;
    logic [FlitBytes-1:0] dpar;
  } ckb_hn_beat_t;

  // One write-line beat on its way from the DAT in buffer to the write buffer
  typedef struct packed {
    logic [WrEntW-1:0] entry;
    logic beat;
    logic [HalfW-1:0] data;
    logic [FlitBytes-1:0] dpar;
  } ckb_hn_wbeat_t;

  // Answer sources at an agent port
  localparam int unsigned NumRspSrc = 2;
  localparam int unsigned RspSrcTrk = 0;
  localparam int unsigned RspSrcLock = 1;
  localparam int unsigned WdataLatency = 2;  // write data beats follow the take by this many cycles

  // SNOOP FILTER OPERATIONS
  typedef enum logic [1:0] {
    SF_ACQ   = 2'd0,  // lookup of an acquire request, final state written when nothing is waited on
    SF_FINAL = 2'd1,  // final state of an acquire request after its snoops and waits
    SF_REL   = 2'd2,  // release-class message: clears the owner if the sender owns the line
    SF_EVICT = 2'd3   // eviction tracker reads the victim's holders at its way
  } ckb_hn_sf_op_e;

  typedef enum logic [2:0] {
    SFR_DONE    = 3'd0,  // final state written (or none needed)
    SFR_SNOOP   = 3'd1,  // holders to snoop, nothing written
    SFR_WAIT    = 3'd2,  // requester is the owner: wait for its release-class message (H5)
    SFR_VICTIM  = 3'd3,  // set full: way is a victim, its holders returned
    SFR_FULL    = 3'd4,  // every way of the set has an active transaction
    SFR_APPLIED = 3'd5,  // release-class message from the owner: owner cleared
    SFR_STALE   = 3'd6   // release-class message from an agent that is not the owner
  } ckb_hn_sf_res_e;

  typedef struct packed {
    ckb_hn_sf_op_e op;
    ckb_hn_kind_e kind;
    logic [HnTrkW-1:0] trk;          // request or eviction tracker, excluded from the busy check
    logic [AgentW-1:0] agent;      // requester, or sender of a release-class message
    logic [LineAddrW-1:0] laddr;   // SF_FINAL of a hand-over: the requester's line
    logic [WayW-1:0] way;          // SF_FINAL and SF_EVICT
    logic way_valid;               // SF_FINAL: the tracker holds a way
    ckb_hn_agents_t returned;      // SF_FINAL: agents that answered RETURNED, cleared
  } ckb_hn_sf_req_t;

  typedef struct packed {
    ckb_hn_sf_res_e res;
    ckb_hn_sf_op_e op;
    logic [HnTrkW-1:0] trk;
    logic [AgentW-1:0] agent;
    logic [LineAddrW-1:0] laddr;
    logic hit;
    logic [WayW-1:0] way;          // hit, allocated or victim way
    logic way_valid;
    ckb_hn_agents_t sharers;       // state before the operation, down agents masked
    logic owner_valid;
    logic [AgentW-1:0] owner;
    logic [LineAddrW-1:0] victim_laddr;
    logic freed;                   // the way was freed by this operation
    logic par_err;                 // entry parity error, nothing written
  } ckb_hn_sf_rsp_t;

  // Ways held by request trackers, read by the victim choice and the free check
  typedef struct packed {
    logic valid;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } ckb_hn_way_hold_t;

  // MEMORY REQUESTS
  typedef struct packed {
    logic [ReqTrkW-1:0] trk;
    logic [AgentW-1:0] agent;
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
    logic err;                     // answer with error status, no AXI read
  } ckb_hn_mem_rd_t;

  typedef struct packed {
    logic [WrEntW-1:0] entry;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
    logic [LineBytes-1:0] mask;
    logic skip;                    // stale, refused or failed: no AXI write, completes in order
  } ckb_hn_mem_wr_t;

  typedef struct packed {
    logic [WrEntW-1:0] entry;
    logic err;
  } ckb_hn_mem_wdone_t;

  // CONFIGURATION
  localparam int unsigned PageW = 12;                // range registers count 4 KiB pages
  localparam int unsigned PageNumW = AddrW - PageW;

  typedef struct packed {
    logic [PageNumW-1:0] range_base;   // first served page
    logic [PageNumW-1:0] range_limit;  // last served page
    logic [PageNumW-1:0] lock_base;    // first page of the lock window
    logic [PageNumW-1:0] lock_limit;   // last page, window empty while below base
    logic [7:0] snp_timeout;           // prescaler ticks, 0 disables
    logic [7:0] mem_timeout;
    logic [15:0] tick_div;             // cycles per prescaler tick
  } ckb_hn_cfg_t;

  localparam logic [PageNumW-1:0] RangeBaseReset = '0;
  localparam logic [PageNumW-1:0] RangeLimitReset = '1;
  localparam logic [PageNumW-1:0] LockBaseReset = '1;
  localparam logic [PageNumW-1:0] LockLimitReset = '0;
  localparam logic [7:0] SnpTimeoutReset = 8'd64;
  localparam logic [7:0] MemTimeoutReset = 8'd64;
  localparam logic [15:0] HnTickDivReset = 16'd256;

  // FAULTS
  localparam int unsigned HnFaultCodeW = 5;
  localparam int unsigned HnNumFaultCodes = 32;

  typedef enum logic [HnFaultCodeW-1:0] {
    HFC_NONE          = 5'd0,
    HFC_REQ_HDR_PAR   = 5'd1,   // agent contained
    HFC_SRSP_HDR_PAR  = 5'd2,   // agent contained
    HFC_DATI_HDR_PAR  = 5'd3,   // agent contained
    HFC_DATI_DATA_PAR = 5'd4,   // H10
    HFC_NO_CREDIT     = 5'd5,   // flit without credit or credit overflow, agent contained
    HFC_SNP_TAG       = 5'd6,   // snoop response with an unknown tag, agent contained
    HFC_SNP_TIMEOUT   = 5'd7,   // agent contained
    HFC_MEM_TIMEOUT   = 5'd8,
    HFC_MEM_BRESP     = 5'd9,   // memory writes stop, every link taken down
    HFC_MEM_RRESP     = 5'd10,
    HFC_MEM_RDATA_PAR = 5'd11,
    HFC_MEM_RCTL_PAR  = 5'd12,
    HFC_MEM_BCTL_PAR  = 5'd13,
    HFC_SF_PAR        = 5'd14,
    HFC_BUF_PAR       = 5'd15,
    HFC_EGR_PAR       = 5'd16,  // outbound header failed its check after the output register
    HFC_STALE         = 5'd17,
    HFC_LOCK_ERR      = 5'd18,
    HFC_RANGE         = 5'd19
  } ckb_hn_fault_e;

  // A unit that merges or drops a fault sets lost on its report of that cycle, and marks the
  // dropped fault's code in seen, so its status bit is still set.
  typedef struct packed {
    logic lost;                         // an event of this unit was merged or dropped
    logic [HnNumFaultCodes-1:0] seen;   // codes of the dropped faults
    logic valid;
    ckb_hn_fault_e code;
    logic [7:0] index;  // agent, tracker or entry, by code
  } ckb_hn_fault_t;

  // ERROR INJECTION
  typedef enum logic [3:0] {
    HINJ_REQ   = 4'd0,   // inbound flits at the pins
    HINJ_DATI  = 4'd1,
    HINJ_SRSP  = 4'd2,
    HINJ_SNP   = 4'd3,   // outbound flits before the output register
    HINJ_RSP   = 4'd4,
    HINJ_DATO  = 4'd5,
    HINJ_MEM_R = 4'd6,   // memory channels at the pins
    HINJ_MEM_B = 4'd7,
    HINJ_MEM_W = 4'd8,
    HINJ_MEM_AX = 4'd9,
    HINJ_SF    = 4'd10,  // RAM reads
    HINJ_DBUF  = 4'd11,  // DAT in buffer
    HINJ_WBUF  = 4'd12,
    HINJ_RBUF  = 4'd13
  } ckb_hn_inj_point_e;

  typedef struct packed {
    logic armed;
    ckb_hn_inj_point_e point;
    logic [AgentW-1:0] agent;  // agent ports only
    logic [8:0] bit_idx;
  } ckb_hn_inj_t;

  // PARITY
  function automatic logic [AddrBytes-1:0] line_apar(input logic [LineAddrW-1:0] laddr);
    return odd_par_addr({laddr, {LineOffW{1'b0}}});
  endfunction

endpackage
