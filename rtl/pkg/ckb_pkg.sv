// Shared widths, message formats, configuration structs and fault codes.
package ckb_pkg;

  // ADDRESS AND LINE
  localparam int unsigned AddrW = 40;
  localparam int unsigned AddrBytes = 5;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffW;
  localparam int unsigned HalfBytes = 32;
  localparam int unsigned HalfW = 8 * HalfBytes;
  localparam int unsigned LineW = 8 * LineBytes;

  // AXI
  localparam int unsigned AxiIdW = 6;  // widest port ID; narrower ports zero-extend
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiCtlBytes = 5;  // ID, LEN, {LOCK,SIZE,BURST}, {CACHE,QOS}, PROT
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned PortW = 2;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2
  } ckb_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } ckb_resp_e;

  // Control parity byte index on AW and AR
  localparam int unsigned CtlParId = 0;
  localparam int unsigned CtlParLen = 1;
  localparam int unsigned CtlParShape = 2;  // {2'b0, LOCK, SIZE, BURST}
  localparam int unsigned CtlParAttr = 3;  // {CACHE, QOS}
  localparam int unsigned CtlParProt = 4;  // {5'b0, PROT}

  // ENGINE SIZES
  localparam int unsigned NumWrTrk = 48;
  localparam int unsigned NumRdTrk = 48;
  localparam int unsigned TrkW = 6;
  localparam int unsigned NumWrSlot = 96;
  localparam int unsigned WrSlotW = 7;
  localparam int unsigned NumRdSlot = 64;
  localparam int unsigned RdSlotW = 6;
  localparam int unsigned BufRows = 96;
  localparam int unsigned BufRowW = 320;  // 256 data, 32 parity, 32 mask
  localparam int unsigned BufAddrW = 7;
  localparam int unsigned MaxWackOutstanding = 127;
  localparam int unsigned WaitLinesMax = 64;  // lines of a port waiting for W data

  // ORDERING
  localparam int unsigned NumDom = 64;
  localparam int unsigned DomW = 6;
  localparam int unsigned SeqW = 8;

  typedef enum logic [1:0] {
    DMODE_PER_ID   = 2'd0,
    DMODE_PER_PORT = 2'd1,
    DMODE_RELAXED  = 2'd2
  } ckb_dmode_e;

  // FABRIC
  localparam int unsigned FlitW = 256;
  localparam int unsigned FlitBytes = 32;
  localparam int unsigned TxnW = 8;
  localparam int unsigned CrdW = 7;  // counts 0 to 64
  localparam int unsigned CrdMax = 64;
  localparam int unsigned DatHdrW = 16;
  localparam int unsigned DatHdrBytes = 2;

  typedef enum logic [3:0] {
    OP_NONE       = 4'd0,
    OP_RD_ONCE    = 4'd1,
    OP_GET_OWN    = 4'd2,
    OP_WR_LINE    = 4'd3,
    OP_RELEASE    = 4'd4,
    OP_SNP_INV    = 4'd5,
    OP_SNP_RSP    = 4'd6,
    OP_GRANT      = 4'd7,
    OP_WR_ACK     = 4'd8,
    OP_RD_SHARED  = 4'd9,  // CPU agents of the home node only
    OP_RD_UNIQUE  = 4'd10,
    OP_LOCK       = 4'd11,
    OP_LOCK_GRANT = 4'd12,
    OP_UNLOCK     = 4'd13
  } ckb_op_e;

  // One layout for REQ, SNP, SRSP and RSP flits, every field byte aligned.
  // Bytes 2 to 6 hold the line address with its carried parity.
  typedef struct packed {
    logic [119:0] rsvd;         // bytes 17..31, zero
    logic [SeqW-1:0] seq;       // byte 16
    logic [1:0] dom_rsvd;       // byte 15
    logic [DomW-1:0] domain;
    logic [LineBytes-1:0] mask; // bytes 7..14
    logic [AddrW-1:0] addr;     // bytes 2..6, bits 5:0 zero
    logic [TxnW-1:0] txn;       // byte 1
    logic ordered;              // byte 0, write-line of an ordered domain
    logic rel_class;
    logic pending;
    logic err;
    ckb_op_e op;
  } ckb_flit_t;

  localparam int unsigned FlitAddrByte = 2;

  typedef struct packed {
    logic [5:0] rsvd;
    logic err;
    logic beat;
    logic [TxnW-1:0] txn;
  } ckb_dat_hdr_t;

  typedef enum logic [1:0] {
    LINK_DOWN    = 2'd0,
    LINK_WAIT    = 2'd1,
    LINK_UP      = 2'd2
  } ckb_link_e;

  // FRONT END TO ENGINES
  typedef enum logic [1:0] {
    WL_WRITE = 2'd0,  // mask nonzero, written at the home
    WL_NULL  = 2'd1,  // mask zero, resolved without fabric traffic
    WL_DROP  = 2'd2   // not performed, resolved with resp and fails an ordered domain
  } ckb_wline_kind_e;

  typedef struct packed {
    ckb_wline_kind_e kind;
    logic first;                  // first entry of the burst
    logic last;                   // last entry of the burst
    ckb_resp_e resp;              // for WL_DROP
    logic [PortW-1:0] port;
    logic [AxiIdW-1:0] id;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;   // odd parity per byte of {laddr, 6'b0}
    logic [LineBytes-1:0] mask;
    logic [LineBytes-1:0] lpar;   // odd parity per lane over data byte and mask bit
    logic [LineW-1:0] data;
  } ckb_wline_t;

  typedef struct packed {
    logic err;                    // answered with resp, no fabric traffic
    ckb_resp_e resp;
    logic first;
    logic last;
    logic [PortW-1:0] port;
    logic [AxiIdW-1:0] id;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
    logic [LineOffW-1:0] offset;  // byte address of the first beat
    logic [2:0] size;
    logic [6:0] nbeats;           // 1 to 64 beats in this piece
    logic fixed;                  // every beat at offset
  } ckb_rline_t;

  // CONFIGURATION
  localparam int unsigned NumWin = 4;
  localparam int unsigned WinGranW = 12;  // 4 KiB
  localparam int unsigned WinBaseW = AddrW - WinGranW;

  typedef struct packed {
    logic en;
    logic [5:0] size_log2;        // 12 to 40
    logic [WinBaseW-1:0] base;    // address bits 39:12
    logic [WinBaseW-1:0] target;
  } ckb_win_t;

  typedef struct packed {
    logic [3:0] weight;
    logic [TrkW-1:0] wr_trk_cap;
    logic [TrkW-1:0] rd_trk_cap;
    logic [WrSlotW-1:0] wr_slot_cap;
    logic [RdSlotW:0] rd_slot_cap;
  } ckb_qos_t;

  typedef struct packed {
    ckb_win_t [NumWin-1:0] win;
    ckb_dmode_e dmode;
    ckb_qos_t qos;
  } ckb_port_cfg_t;

  typedef struct packed {
    logic [3:0] retry_max;
    logic [15:0] flush_limit;     // cycles
    logic [7:0] timeout_limit;    // prescaler ticks
    logic [15:0] tick_div;        // cycles per prescaler tick
  } ckb_glb_cfg_t;


  // REGISTER MAP (byte offsets on APB)
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegState = 12'h004;
  localparam logic [11:0] RegCmd = 12'h008;
  localparam logic [11:0] RegRetryMax = 12'h00C;
  localparam logic [11:0] RegFlushLimit = 12'h010;
  localparam logic [11:0] RegTimeout = 12'h014;
  localparam logic [11:0] RegTickDiv = 12'h018;
  localparam logic [11:0] RegFaultStatus = 12'h020;
  localparam logic [11:0] RegFaultPromote = 12'h024;
  localparam logic [11:0] RegFaultIrqEn = 12'h028;
  localparam logic [11:0] RegFaultFirst = 12'h02C;
  localparam logic [11:0] RegInjCtrl = 12'h030;
  localparam logic [11:0] RegDomFailedLo = 12'h040;
  localparam logic [11:0] RegDomFailedHi = 12'h044;
  localparam logic [11:0] RegShadowBase = 12'h100;  // plus port times RegPortStride
  localparam logic [11:0] RegActiveBase = 12'h200;
  localparam logic [11:0] RegPortStride = 12'h040;
  localparam logic [11:0] RegPortDmode = 12'h000;
  localparam logic [11:0] RegPortQos = 12'h004;
  localparam logic [11:0] RegPortWinBase = 12'h010;  // plus window times RegWinStride
  localparam logic [11:0] RegPortWinTarget = 12'h014;
  localparam logic [11:0] RegPortWinCfg = 12'h018;
  localparam logic [11:0] RegWinStride = 12'h00C;

  localparam logic [15:0] IdMagic = 16'hCB10;
  localparam logic [7:0] IdVersion = 8'h10;  // release 1.0, major and minor nibbles

  localparam logic [3:0] RetryMaxReset = 4'd4;
  localparam logic [15:0] FlushLimitReset = 16'd1024;
  localparam logic [7:0] TimeoutReset = 8'd64;
  localparam logic [15:0] TickDivReset = 16'd256;

  // FAULTS
  localparam int unsigned FaultCodeW = 5;
  localparam int unsigned NumFaultCodes = 32;

  typedef enum logic [FaultCodeW-1:0] {
    FC_NONE          = 5'd0,
    FC_AW_ADDR_PAR   = 5'd1,
    FC_AW_CTL_PAR    = 5'd2,
    FC_AR_ADDR_PAR   = 5'd3,
    FC_AR_CTL_PAR    = 5'd4,
    FC_W_PAR         = 5'd5,
    FC_WBUF_PAR      = 5'd6,
    FC_ROB_PAR       = 5'd7,
    FC_DATI_PAR      = 5'd8,
    FC_SNP_HDR_PAR   = 5'd9,
    FC_RSP_HDR_PAR   = 5'd10,
    FC_DATI_HDR_PAR  = 5'd11,
    FC_REQ_EGR_PAR   = 5'd12,
    FC_DATO_HDR_PAR  = 5'd13,
    FC_DATO_DATA_PAR = 5'd14,
    FC_SRSP_EGR_PAR  = 5'd15,
    FC_B_EGR_PAR     = 5'd16,
    FC_R_HDR_PAR     = 5'd17,
    FC_R_DATA_PAR    = 5'd18,
    FC_TO_GRANT      = 5'd19,
    FC_TO_WACK       = 5'd20,
    FC_TO_RDATA      = 5'd21,
    FC_WDOG          = 5'd22,
    FC_PROTO         = 5'd23,
    FC_LINK_LOST     = 5'd24,
    FC_WIN_MISS      = 5'd25,
    FC_GRANT_ERR     = 5'd26,
    FC_WACK_ERR      = 5'd27,
    FC_WLAST         = 5'd28
  } ckb_fault_e;

  // Classes that are fatal out of reset; the promote register adds more.
  localparam logic [NumFaultCodes-1:0] FatalDefault =
      (32'd1 << FC_AW_CTL_PAR) | (32'd1 << FC_AR_CTL_PAR) | (32'd1 << FC_SNP_HDR_PAR) |
      (32'd1 << FC_RSP_HDR_PAR) | (32'd1 << FC_DATI_HDR_PAR) | (32'd1 << FC_REQ_EGR_PAR) |
      (32'd1 << FC_DATO_HDR_PAR) | (32'd1 << FC_SRSP_EGR_PAR) | (32'd1 << FC_B_EGR_PAR) |
      (32'd1 << FC_R_HDR_PAR) | (32'd1 << FC_TO_GRANT) | (32'd1 << FC_TO_WACK) |
      (32'd1 << FC_TO_RDATA) | (32'd1 << FC_WDOG) | (32'd1 << FC_PROTO) |
      (32'd1 << FC_LINK_LOST) | (32'd1 << FC_WLAST);

  // Classes whose occurrence means a message the home may wait on was lost
  localparam logic [NumFaultCodes-1:0] ForcedEndCodes =
      (32'd1 << FC_SNP_HDR_PAR) | (32'd1 << FC_RSP_HDR_PAR) | (32'd1 << FC_DATI_HDR_PAR) |
      (32'd1 << FC_REQ_EGR_PAR) | (32'd1 << FC_DATO_HDR_PAR) | (32'd1 << FC_SRSP_EGR_PAR) |
      (32'd1 << FC_LINK_LOST);

  typedef struct packed {
    logic valid;
    ckb_fault_e code;
    logic [7:0] index;  // tracker, slot or port, by code
  } ckb_fault_t;

  // ERROR INJECTION
  typedef enum logic [3:0] {
    INJ_AW     = 4'd0,
    INJ_W      = 4'd1,
    INJ_AR     = 4'd2,
    INJ_SNP    = 4'd3,
    INJ_RSP    = 4'd4,
    INJ_DATI   = 4'd5,
    INJ_REQ    = 4'd6,
    INJ_DATO   = 4'd7,
    INJ_SRSP   = 4'd8,
    INJ_B      = 4'd9,
    INJ_R      = 4'd10,
    INJ_WBUF   = 4'd11,
    INJ_ROB    = 4'd12,
    INJ_TMO    = 4'd13,
    INJ_WDOG   = 4'd14
  } ckb_inj_point_e;

  // An armed flip acts on the next transfer at its point; the unit pulses fire.
  typedef struct packed {
    logic armed;
    ckb_inj_point_e point;
    logic [8:0] bit_idx;  // bit of the transfer and its parity, by point
  } ckb_inj_t;

  // WATCHDOG OBSERVATION
  typedef struct packed {
    logic valid;
    logic ordered;
    logic [DomW-1:0] domain;
    logic [SeqW-1:0] seq;
    logic [TxnW-1:0] txn;
    logic err;
  } ckb_obs_t;

  // A line of an older burst merged into a newer burst's tracker
  typedef struct packed {
    logic valid;
    logic [TrkW-1:0] trk;          // tracker merged into
    logic [WrSlotW-1:0] old_slot;  // its slot before the merge
    logic [WrSlotW-1:0] new_slot;  // the newer burst's slot, carried from now on
  } ckb_merge_obs_t;

  // CONTROLLER
  typedef enum logic [1:0] {
    STATE_RUN   = 2'd0,
    STATE_FLUSH = 2'd1,
    STATE_SAFE  = 2'd2
  } ckb_state_e;

  typedef enum logic [2:0] {
    APPLY_IDLE     = 3'd0,
    APPLY_BUSY     = 3'd1,
    APPLY_DONE     = 3'd2,
    APPLY_REJECTED = 3'd3,  // requested during a flush or in the safe state
    APPLY_ABORTED  = 3'd4   // a flush started during the transfer
  } ckb_apply_e;

  // PARITY
  function automatic logic odd_par8(input logic [7:0] value);
    return ~(^value);
  endfunction

  function automatic logic [FlitBytes-1:0] odd_par_flit(input logic [FlitW-1:0] value);
    logic [FlitBytes-1:0] parity;
    for (int unsigned i = 0; i < FlitBytes; i++) begin
      parity[i] = ~(^value[8*i+:8]);
    end
    return parity;
  endfunction

  function automatic logic [AddrBytes-1:0] odd_par_addr(input logic [AddrW-1:0] value);
    logic [AddrBytes-1:0] parity;
    for (int unsigned i = 0; i < AddrBytes; i++) begin
      parity[i] = ~(^value[8*i+:8]);
    end
    return parity;
  endfunction

  function automatic logic [AxiCtlBytes*8-1:0] axi_ctl_bytes(
      input logic [AxiIdW-1:0] id, input logic [AxiLenW-1:0] len, input logic [2:0] size,
      input logic [1:0] burst, input logic lock, input logic [3:0] cache, input logic [3:0] qos,
      input logic [2:0] prot);
    return {5'd0, prot, cache, qos, 2'd0, lock, size, burst, len, {(8 - AxiIdW) {1'b0}}, id};
  endfunction

endpackage
