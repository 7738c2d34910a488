// Snoop filter S3: result of the operation and the row to write back.
module ckb_hn_sf_update
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4,
    localparam int unsigned EntW = 1 + TagW + NumAgents + 1 + AgentW,
    localparam int unsigned EntBytes = (EntW + 7) / 8,
    localparam int unsigned SlotW = EntW + EntBytes,
    localparam int unsigned RowW = NumWays * SlotW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic walk_i,
    input logic init_i,
    // verilator lint_off UNUSEDSIGNAL
    input ckb_hn_sf_req_t req_i,  // returned above NumAgents unused
    // verilator lint_on UNUSEDSIGNAL
    input logic [SetW-1:0] set_i,
    input logic [NumWays-1:0][EntW-1:0] ents_i,
    input logic par_err_i,
    input logic [NumWays-1:0] hit_vec_i,
    input logic hit_i,
    input logic [WayW-1:0] sel_way_i,
    input logic [EntW-1:0] sel_i,
    input logic free_any_i,
    input logic [WayW-1:0] free_way_i,
    input logic idle_any_i,
    input logic [WayW-1:0] victim_way_i,
    input logic [EntW-1:0] victim_i,
    input logic [NumWays-1:0] busy_i,
    input logic [NumAgents-1:0] mask_i,
    output logic we_o,
    output logic [RowW-1:0] wdata_o,
    output ckb_hn_sf_rsp_t rsp_o,
    output logic victim_taken_o
);

  typedef struct packed {
    logic valid;
    logic [TagW-1:0] tag;
    logic [NumAgents-1:0] pres;
    logic ov;
    logic [AgentW-1:0] own;
  } ent_t;

  function automatic logic [NumAgents-1:0] agent_bit(input logic [AgentW-1:0] agent);
    return NumAgents'(1) << agent;
  endfunction

  // Holders left once the masked agents are taken out
  function automatic ent_t visible(input ent_t e, input logic [NumAgents-1:0] mask);
    ent_t v;
    v = e;
    v.pres = e.valid ? (e.pres & ~mask) : '0;
    v.ov = e.valid && e.ov && ((mask & agent_bit(e.own)) == '0);
    return v;
  endfunction

  function automatic logic [SlotW-1:0] encode(input ent_t e);
    logic [EntBytes*8-1:0] padded;
    logic [  EntBytes-1:0] par;
    padded = {{(EntBytes * 8 - EntW) {1'b0}}, e};
    for (int b = 0; b < EntBytes; b++) begin
      par[b] = odd_par8(padded[b*8+:8]);
    end
    return {par, e};
  endfunction

  ent_t sel;
  ent_t victim;
  ent_t sel_vis;
  ent_t victim_vis;
  logic [NumAgents-1:0] me;
  logic [NumAgents-1:0] returned;
  logic [TagW-1:0] tag;
  logic record;
  logic exclusive;
  logic owner_is_me;
  logic snoop_need;
  logic wait_need;
  logic same_line;

  assign sel = ent_t'(sel_i);
  assign victim = ent_t'(victim_i);
  assign sel_vis = visible(sel, mask_i);
  assign victim_vis = visible(victim, mask_i);
  assign me = agent_bit(req_i.agent);
  assign returned = req_i.returned[NumAgents-1:0];
  assign tag = req_i.laddr[LineAddrW-1:SetW];

  // A down requester is never recorded
  assign record = (req_i.kind != KIND_RD_ONCE) && (me != '0) && ((me & mask_i) == '0);
  assign exclusive = (req_i.kind == KIND_GET_OWN) || (req_i.kind == KIND_RD_UNIQUE);
  assign owner_is_me = sel_vis.ov && (sel.own == req_i.agent);
  assign snoop_need = (sel_vis.ov && !owner_is_me) || (exclusive && ((sel_vis.pres & ~me) != '0));
  assign wait_need = (req_i.kind != KIND_RD_ONCE) && owner_is_me;
  assign same_line = hit_vec_i[req_i.way];

  // FINAL STATE OF THE REQUEST'S KIND
  function automatic ent_t final_state(input ent_t base, input ckb_hn_kind_e kind, input logic rec,
                                       input logic [NumAgents-1:0] agent_vec,
                                       input logic [AgentW-1:0] agent);
    ent_t e;
    e = base;
    case (kind)
      KIND_RD_SHARED: begin
        e.pres = base.pres | (rec ? agent_vec : '0);
        e.ov   = 1'b0;
      end
      KIND_GET_OWN, KIND_RD_UNIQUE: begin
        e.pres = '0;
        e.ov   = rec;
        e.own  = agent;
      end
      default: ;
    endcase
    return e;
  endfunction

  // DECISION
  ckb_hn_sf_res_e res;
  logic op_write;
  logic [WayW-1:0] target;
  ent_t op_ent;
  ent_t base;
  logic way_valid;
  logic [WayW-1:0] way;
  logic hit;
  logic freed;
  logic show_victim;

  always_comb begin
    res = SFR_DONE;
    op_write = 1'b0;
    target = sel_way_i;
    base = '0;
    op_ent = '0;
    way_valid = 1'b0;
    way = sel_way_i;
    hit = hit_i;
    freed = 1'b0;
    show_victim = 1'b0;

    case (req_i.op)
      SF_ACQ: begin
        if (hit_i) begin
          if (wait_need) begin
            res = SFR_WAIT;
            way_valid = 1'b1;
          end else if (snoop_need) begin
            res = SFR_SNOOP;
            way_valid = 1'b1;
          end else begin
            res = SFR_DONE;
            way_valid = 1'b1;
            op_write = (req_i.kind != KIND_RD_ONCE);
            op_ent = final_state(sel_vis, req_i.kind, record, me, req_i.agent);
          end
        end else if (!record) begin
          res = SFR_DONE;
        end else if (free_any_i) begin
          res = SFR_DONE;
          way_valid = 1'b1;
          way = free_way_i;
          target = free_way_i;
          op_write = 1'b1;
          base.valid = 1'b1;
          base.tag = tag;
          op_ent = final_state(base, req_i.kind, record, me, req_i.agent);
        end else if (idle_any_i) begin
          res = SFR_VICTIM;
          way_valid = 1'b1;
          way = victim_way_i;
          show_victim = 1'b1;
        end else begin
          res = SFR_FULL;
        end
      end

      SF_REL: begin
        res = SFR_STALE;
        if (hit_i && owner_is_me) begin
          res = SFR_APPLIED;
          op_write = 1'b1;
          freed = (sel_vis.pres == '0) && !busy_i[sel_way_i];
          op_ent = sel_vis;
          op_ent.ov = 1'b0;
          op_ent.valid = !freed;
        end
      end

      SF_FINAL: begin
        hit = same_line;
        if (req_i.way_valid) begin
          op_write = 1'b1;
          // A way that does not hold the line is a hand-over: the victim's state is gone
          if (same_line) begin
            base = sel_vis;
            base.pres = sel_vis.pres & ~returned;
            base.ov = sel_vis.ov && ((returned & agent_bit(sel.own)) == '0);
          end else begin
            base.valid = 1'b1;
            base.tag   = tag;
          end
          op_ent = final_state(base, req_i.kind, record, me, req_i.agent);
          freed = (op_ent.pres == '0) && !op_ent.ov && !busy_i[sel_way_i];
          op_ent.valid = !freed;
        end
      end

      default: begin
        // SF_EVICT reads the holders at its way
        hit = sel.valid;
        show_victim = sel.valid;
      end
    endcase

    if (par_err_i) begin
      res = (req_i.op == SF_ACQ) ? SFR_FULL : ((req_i.op == SF_REL) ? SFR_STALE : SFR_DONE);
      op_write = 1'b0;
      way_valid = 1'b0;
      freed = 1'b0;
    end
  end

  // WALK
  // Every way drops the masked agents, and a way left with no holder is freed when no tracker
  // holds it.
  ent_t [NumWays-1:0] walk_ents;
  logic [NumWays-1:0] walk_changed;

  for (genvar w = 0; w < NumWays; w++) begin : g_walk
    ent_t e;
    ent_t v;
    logic empty;

    assign e = ent_t'(ents_i[w]);
    assign v = visible(e, mask_i);
    assign empty = (v.pres == '0) && !v.ov;

    always_comb begin
      walk_ents[w] = v;
      walk_ents[w].valid = e.valid && !(empty && !busy_i[w]);
      walk_changed[w] = e.valid && ((v.pres != e.pres) || (v.ov != e.ov) || !walk_ents[w].valid);
    end
  end

  // ROW TO WRITE
  logic [NumWays-1:0][SlotW-1:0] slots;

  for (genvar w = 0; w < NumWays; w++) begin : g_row
    ent_t n;

    always_comb begin
      n = ent_t'(ents_i[w]);
      if (init_i) begin
        n = '0;
      end else if (walk_i) begin
        n = walk_ents[w];
      end else if (op_write && (target == WayW'(w))) begin
        n = op_ent;
      end
    end

    assign slots[w] = encode(n);
  end

  assign wdata_o = slots;
  assign we_o = !par_err_i && (init_i || (walk_i ? (walk_changed != '0) : op_write));
  assign victim_taken_o = !walk_i && !init_i && (res == SFR_VICTIM);

  // RESULT
  ent_t shown;

  assign shown = show_victim && (req_i.op == SF_ACQ) ? victim_vis : sel_vis;

  always_comb begin
    rsp_o              = '0;
    rsp_o.res          = res;
    rsp_o.op           = req_i.op;
    rsp_o.trk          = req_i.trk;
    rsp_o.agent        = req_i.agent;
    rsp_o.laddr        = req_i.laddr;
    rsp_o.hit          = hit;
    rsp_o.way          = way;
    rsp_o.way_valid    = way_valid;
    rsp_o.sharers      = MaxAgents'(shown.pres);
    rsp_o.owner_valid  = shown.ov;
    rsp_o.owner        = shown.own;
    rsp_o.victim_laddr = (show_victim && shown.valid) ? {shown.tag, set_i} : '0;
    rsp_o.freed        = freed;
    rsp_o.par_err      = par_err_i;
  end

  `include "ckb_assert.svh"
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_walk_not_op, !(walk_i && op_write))
  `CKB_ASSERT(a_freed_not_busy, !(freed && busy_i[sel_way_i]))
  `CKB_ASSERT(a_free_before_victim, (res == SFR_VICTIM) |-> !free_any_i)
  `CKB_ASSERT(a_victim_not_busy, ((res == SFR_VICTIM) && !par_err_i) |-> !busy_i[victim_way_i])
  `CKB_ASSERT(a_alloc_free_way, (op_write && !hit_i && (req_i.op == SF_ACQ)) |-> free_any_i)
  // verilator lint_on SYNCASYNCNET

endmodule
