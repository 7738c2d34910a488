// Types and sizes used only inside the transaction table.
package ckb_hn_trk_pkg;

  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  // REQUEST TRACKER
  typedef enum logic [3:0] {
    RT_FREE      = 4'd0,
    RT_CHAIN     = 4'd1,   // behind an earlier tracker of its line
    RT_ACQ       = 4'd2,   // SF_ACQ to send
    RT_ACQ_WAIT  = 4'd3,
    RT_OWN_WAIT  = 4'd4,   // H5: waits for its own agent's release-class message
    RT_RETRY     = 4'd5,   // set full or no eviction tracker: SF_ACQ again later
    RT_SNOOP     = 4'd6,
    RT_FINAL     = 4'd7,   // SF_FINAL to send
    RT_FINAL_WAIT = 4'd8,
    RT_EVICT     = 4'd9,   // way held, waits for the eviction's hand-over
    RT_MEM       = 4'd10,  // memory read to check and send
    RT_MEM_CHK   = 4'd11,
    RT_MEM_WAIT  = 4'd12,
    RT_GRANT     = 4'd13,
    RT_DONE      = 4'd14
  } ckb_hn_rt_state_e;

  // EVICTION TRACKER
  typedef enum logic [2:0] {
    ET_FREE       = 3'd0,
    ET_CHAIN      = 3'd1,
    ET_EVICT      = 3'd2,  // SF_EVICT to send
    ET_EVICT_WAIT = 3'd3,
    ET_SNOOP      = 3'd4,
    ET_FINAL      = 3'd5,  // hand-over SF_FINAL to send
    ET_FINAL_WAIT = 3'd6,
    ET_DONE       = 3'd7
  } ckb_hn_et_state_e;

  // WRITE ENTRY
  typedef enum logic [1:0] {
    WE_FREE = 2'd0,
    WE_REL  = 2'd1,  // admitted, not yet applied
    WE_MEM  = 2'd2,  // applied, memory write not yet answered
    WE_ACK  = 2'd3   // write-ack to send
  } ckb_hn_we_state_e;

  // RELEASE QUEUE
  localparam int unsigned RelQDepth = 16;
  localparam int unsigned RelQW = 4;

  typedef struct packed {
    logic is_wl;
    logic [WrEntW-1:0] entry;
    logic [AgentW-1:0] agent;
    logic [LineAddrW-1:0] laddr;
    logic range_err;
    logic data_err;
    logic ordered;
    logic [DomW-1:0] domain;
    logic mask_zero;
  } ckb_hn_relq_t;

  // ANSWER QUEUE PER AGENT
  localparam int unsigned RspQDepth = 4;
  // Grants of one agent between the decision and the pins: this queue, the port's two and the
  // sent report
  localparam int unsigned GrantSeqW = 3;

  // OTHER
  localparam logic [HnTrkW-1:0] NoTrk = '1;  // SF_REL names no tracker
  localparam int unsigned RetryW = 4;  // a tracker that found its set full asks again in 16 cycles
  localparam int unsigned StaleQDepth = 16;

endpackage
