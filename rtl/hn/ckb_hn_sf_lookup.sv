// Snoop filter S2: parity check, tag compare, masked holders, way picks.
module ckb_hn_sf_lookup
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

    input  logic                           check_i,       // a read row: check its parity
    input  logic [     RowW-1:0]           row_i,
    input  logic                           by_way_i,      // select way_i, else the hit way
    input  logic [     TagW-1:0]           tag_i,
    input  logic [     WayW-1:0]           way_i,
    input  logic [  NumWays-1:0]           busy_i,
    input  logic [NumAgents-1:0]           mask_i,        // agents under link-down
    input  logic [     WayW-1:0]           rot_i,         // victim search starts here
    output logic [  NumWays-1:0][EntW-1:0] ents_o,
    output logic                           par_err_o,
    output logic [  NumWays-1:0]           hit_vec_o,
    output logic                           hit_o,
    output logic [     WayW-1:0]           sel_way_o,
    output logic [     EntW-1:0]           sel_o,
    output logic                           free_any_o,
    output logic [     WayW-1:0]           free_way_o,
    output logic                           idle_any_o,
    output logic [     WayW-1:0]           victim_way_o,
    output logic [     EntW-1:0]           victim_o
);

  typedef struct packed {
    logic valid;
    logic [TagW-1:0] tag;
    logic [NumAgents-1:0] pres;
    logic ov;
    logic [AgentW-1:0] own;
  } ent_t;

  function automatic logic [WayW-1:0] lowest(input logic [NumWays-1:0] vec);
    logic [WayW-1:0] idx;
    idx = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (vec[w]) idx = WayW'(w);
    end
    return idx;
  endfunction

  function automatic logic [EntW-1:0] pick(input logic [NumWays-1:0][EntW-1:0] ents,
                                           input logic [NumWays-1:0] onehot);
    logic [EntW-1:0] value;
    value = '0;
    for (int w = 0; w < NumWays; w++) begin
      value = value | (ents[w] & {EntW{onehot[w]}});
    end
    return value;
  endfunction

  // PER WAY
  ent_t [NumWays-1:0] ent;
  logic [NumWays-1:0] way_err;
  logic [NumWays-1:0] free;
  logic [NumWays-1:0] idle;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    logic [EntW-1:0] bits;
    logic [EntBytes-1:0] par;
    logic [EntBytes*8-1:0] padded;
    logic [EntBytes-1:0] byte_ok;
    logic owner_seen;

    assign {par, bits} = row_i[w*SlotW+:SlotW];
    assign ent[w] = ent_t'(bits);
    assign ents_o[w] = bits;
    assign padded = {{(EntBytes * 8 - EntW) {1'b0}}, bits};

    for (genvar b = 0; b < EntBytes; b++) begin : g_byte
      assign byte_ok[b] = ^{par[b], padded[b*8+:8]};
    end

    assign way_err[w] = (byte_ok != '1);
    assign hit_vec_o[w] = ent[w].valid && (ent[w].tag == tag_i);
    assign owner_seen = ent[w].ov && ((mask_i & (NumAgents'(1) << ent[w].own)) == '0);
    assign free[w] = !ent[w].valid ||
        (((ent[w].pres & ~mask_i) == '0) && !owner_seen && !busy_i[w]);
    assign idle[w] = ent[w].valid && !busy_i[w];
  end

  assign par_err_o = check_i && (way_err != '0);

  // HIT OR NAMED WAY
  logic [WayW-1:0] hit_way;
  logic [NumWays-1:0] sel_onehot;

  assign hit_o = (hit_vec_o != '0);
  assign hit_way = lowest(hit_vec_o);
  assign sel_way_o = by_way_i ? way_i : hit_way;
  assign sel_onehot = by_way_i ? (NumWays'(1) << way_i) : hit_vec_o;
  assign sel_o = pick(ents_o, sel_onehot);

  // FREE WAY, LOWEST FIRST
  assign free_any_o = (free != '0);
  assign free_way_o = lowest(free);

  // VICTIM, ROTATING
  logic [NumWays-1:0] at_or_above;
  logic [NumWays-1:0] idle_upper;

  assign at_or_above = {NumWays{1'b1}} << rot_i;

  assign idle_upper = idle & at_or_above;
  assign idle_any_o = (idle != '0);
  assign victim_way_o = (idle_upper != '0) ? lowest(idle_upper) : lowest(idle);
  assign victim_o = pick(ents_o, NumWays'(1) << victim_way_o);

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_one_hit, !check_i || par_err_o || $onehot0(hit_vec_o))
  `CKB_ASSERT(a_victim_idle, !check_i || !idle_any_o || idle[victim_way_o])
  `CKB_ASSERT(a_free_pick, !check_i || !free_any_o || free[free_way_o])

endmodule
