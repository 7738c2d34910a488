// Unit testbench of the safety unit with reference models of fault collection and watchdog rules.
module tb_safety;
  timeunit 1ns; timeprecision 1ps;

  import ckb_pkg::*;

  localparam int unsigned NumSrc = 16;
  localparam int unsigned NumInj = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset is asserted with an edge at the start, so a random start state is cleared at once.
  initial #0.2 rst_n = 1'b0;
  always #1 clk = ~clk;

  ckb_fault_t     [       NumSrc-1:0] fault_in;
  ckb_obs_t                           obs_wrline;
  ckb_obs_t                           obs_wack;
  ckb_obs_t                           obs_b;
  ckb_merge_obs_t                     obs_merge;
  ckb_glb_cfg_t                       glb_cfg;
  logic           [NumFaultCodes-1:0] status_clr;
  logic           [NumFaultCodes-1:0] promote;
  logic           [NumFaultCodes-1:0] irq_en;
  logic                               inj_arm;
  ckb_inj_point_e                     inj_point;
  logic           [              8:0] inj_bit;
  logic           [NumFaultCodes-1:0] status;
  ckb_fault_t                         first;
  logic                               inj_armed;
  ckb_inj_t                           inj;
  logic           [       NumInj-1:0] inj_fire;
  logic                               tick;
  logic                               fatal;
  logic                               forced_end;
  logic                               fault_irq;
  logic                               fault_fatal;
  logic                               fault_event;
  logic           [   FaultCodeW-1:0] fault_code;

  ckb_safety #(
      .NumSrc (NumSrc),
      .NumInj (NumInj),
      .InjLate(8'b0000_1010)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fault_i      (fault_in),
      .obs_wrline_i (obs_wrline),
      .obs_wack_i   (obs_wack),
      .obs_b_i      (obs_b),
      .obs_merge_i  (obs_merge),
      .glb_cfg_i    (glb_cfg),
      .status_clr_i (status_clr),
      .promote_i    (promote),
      .irq_en_i     (irq_en),
      .inj_arm_i    (inj_arm),
      .inj_point_i  (inj_point),
      .inj_bit_i    (inj_bit),
      .status_o     (status),
      .first_o      (first),
      .inj_armed_o  (inj_armed),
      .inj_o        (inj),
      .inj_fire_i   (inj_fire),
      .tick_o       (tick),
      .fatal_o      (fatal),
      .forced_end_o (forced_end),
      .fault_irq_o  (fault_irq),
      .fault_fatal_o(fault_fatal),
      .fault_event_o(fault_event),
      .fault_code_o (fault_code)
  );

  int errors = 0;
  int cycle = 0;
  int event_log_cycle[$];
  logic [FaultCodeW-1:0] event_log_code[$];
  int tick_cycles[$];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fault_event) begin
      event_log_cycle.push_back(cycle);
      event_log_code.push_back(fault_code);
    end
    if (rst_n && tick) tick_cycles.push_back(cycle);
  end

  // REFERENCE MODEL
  // Written from the collection rules: status is set by every event and cleared by
  // status_clr_i, the event shows the lowest source, first is kept until status is zero.
  logic                           model_on = 1'b0;
  logic       [NumFaultCodes-1:0] m_status = '0;
  ckb_fault_t                     m_first = '0;
  logic                           m_event = 1'b0;
  logic       [   FaultCodeW-1:0] m_code = '0;
  logic                           m_fatal = 1'b0;
  logic                           m_irq = 1'b0;
  logic                           m_forced = 1'b0;
  int                             model_checks = 0;

  always @(posedge clk) begin
    if (model_on) begin
      logic [NumFaultCodes-1:0] set;
      logic [NumFaultCodes-1:0] next_status;
      ckb_fault_t win;
      logic found;
      // compare what the DUT shows now with the model's view from the previous edge
      // a clear takes effect at the edge that ends its cycle, as a fault does
      if (status !== m_status) fail($sformatf("status %h, model %h", status, m_status));
      if (first !== ((m_status != 0) ? m_first : '0))
        fail($sformatf("first %h, model %h", first, m_first));
      if (fault_event !== m_event) fail("event differs from model");
      if (m_event && fault_code !== m_code)
        fail($sformatf("code %0d, model %0d", fault_code, m_code));
      if (fault_fatal !== m_fatal) fail("fatal differs from model");
      if (fault_irq !== m_irq) fail("irq differs from model");
      if (forced_end !== m_forced) fail("forced end differs from model");
      model_checks++;
      // advance the model
      m_fatal = |(m_status & (FatalDefault | promote));
      m_irq = |(m_status & irq_en);
      set = '0;
      found = 1'b0;
      win = '0;
      for (int i = 0; i < NumSrc; i++) begin
        if (fault_in[i].valid) begin
          set[fault_in[i].code] = 1'b1;
          if (!found) begin
            win   = fault_in[i];
            found = 1'b1;
          end
        end
      end
      next_status = (m_status & ~status_clr) | set;
      if (next_status == 0) m_first = '0;
      else if ((!m_first.valid || (m_status & ~status_clr) == 0) && found) m_first = win;
      m_status = next_status;
      m_event  = found;
      m_code   = win.code;
      if (set & ForcedEndCodes) m_forced = 1'b1;
    end
  end

  task automatic idle();
    fault_in = '0;
    obs_wrline = '0;
    obs_wack = '0;
    obs_b = '0;
    obs_merge = '0;
    status_clr = '0;
    inj_arm = 1'b0;
    inj_point = INJ_AW;
    inj_bit = '0;
    inj_fire = '0;
  endtask

  function automatic ckb_fault_t make_fault(input ckb_fault_e code, input int index);
    ckb_fault_t f;
    f.valid = 1'b1;
    f.code  = code;
    f.index = 8'(index);
    return f;
  endfunction

  task automatic pulse_fault(input int src, input ckb_fault_e code, input int index);
    fault_in[src] = make_fault(code, index);
    step();
    fault_in[src] = '0;
  endtask

  task automatic clear_all();
    status_clr = '1;
    step();
    status_clr = '0;
    step(3);
  endtask

  // TESTS
  task automatic test_collection();
    int since;
    // a logged fault: event, status, first, interrupt, no fatal
    since = cycle;
    pulse_fault(3, FC_W_PAR, 7);
    step(4);
    if (event_log_cycle.size() != 1 || event_log_code[0] != FC_W_PAR)
      fail("one event with FC_W_PAR");
    else if (event_log_cycle[0] - since > 2) fail("event late");
    if (!status[FC_W_PAR]) fail("status bit not set");
    if (!first.valid || first.code != FC_W_PAR || first.index != 8'd7) fail("first record wrong");
    if (!fault_irq) fail("interrupt not raised");
    if (fault_fatal || fatal) fail("logged fault raised fatal");
    // two sources in one cycle: lowest index wins the event, both set status
    event_log_cycle.delete();
    event_log_code.delete();
    fault_in[5] = make_fault(FC_WIN_MISS, 1);
    fault_in[2] = make_fault(FC_ROB_PAR, 2);
    step();
    fault_in = '0;
    step(3);
    if (event_log_code.size() != 1 || event_log_code[0] != FC_ROB_PAR)
      fail("lowest source not chosen");
    if (!status[FC_WIN_MISS] || !status[FC_ROB_PAR]) fail("both status bits expected");
    if (first.code != FC_W_PAR) fail("first record overwritten");
    // clearing one bit keeps the first record, clearing all drops it
    status_clr = 32'd1 << FC_W_PAR;
    step();
    status_clr = '0;
    step(2);
    if (status[FC_W_PAR]) fail("status bit not cleared");
    if (!first.valid || first.code != FC_W_PAR) fail("first record lost while status nonzero");
    // a clear in the cycle in which the same fault recurs keeps the bit, a clear one cycle
    // later removes it at the end of its own cycle
    fault_in[3] = make_fault(FC_WIN_MISS, 4);
    status_clr  = 32'd1 << FC_WIN_MISS;
    step();
    if (!status[FC_WIN_MISS]) fail("clear in the cycle of a recurring fault took its bit");
    fault_in = '0;
    step();
    status_clr = '0;
    if (status[FC_WIN_MISS]) fail("clear not shown in the cycle after it");
    if (!status[FC_ROB_PAR]) fail("clear of one bit took another");
    clear_all();
    if (status != 0 || first.valid || fault_irq) fail("clear all left state");
    // fatal classes, forced end and promotion
    pulse_fault(0, FC_PROTO, 3);
    step(3);
    if (!fault_fatal || !fatal) fail("FC_PROTO not fatal");
    if (forced_end) fail("FC_PROTO set forced end");
    clear_all();
    if (fault_fatal) fail("fatal stayed after clear");
    pulse_fault(1, FC_LINK_LOST, 0);
    step(3);
    if (!forced_end || !fault_fatal) fail("FC_LINK_LOST not fatal with forced end");
    clear_all();
    if (!forced_end) fail("forced end cleared by status clear");
    promote = 32'd1 << FC_W_PAR;
    pulse_fault(4, FC_W_PAR, 0);
    step(3);
    if (!fault_fatal) fail("promoted class not fatal");
    promote = '0;
    step(2);
    if (fault_fatal) fail("fatal stayed after promotion removed");
    irq_en = '0;
    step(2);
    if (fault_irq) fail("interrupt with every enable off");
    irq_en = '1;
    clear_all();
  endtask

  // Random events against the model, with clears and promotion changes.
  task automatic test_random(input int cycles);
    model_on = 1'b1;
    // the model starts from the state reached here
    m_status = status;
    m_first = first;
    m_event = 1'b0;
    m_fatal = fault_fatal;
    m_irq = fault_irq;
    m_forced = forced_end;
    for (int c = 0; c < cycles; c++) begin
      for (int i = 0; i < NumSrc; i++) begin
        fault_in[i] = '0;
        if ($urandom_range(0, 19) == 0) begin
          fault_in[i] = make_fault(ckb_fault_e'($urandom_range(1, 27)), $urandom_range(0, 255));
        end
      end
      status_clr = ($urandom_range(0, 9) == 0) ? $urandom() : '0;
      if ($urandom_range(0, 49) == 0) status_clr = '1;
      if ($urandom_range(0, 99) == 0) promote = $urandom();
      if ($urandom_range(0, 99) == 0) irq_en = $urandom();
      step();
    end
    fault_in   = '0;
    status_clr = '0;
    step(3);
    model_on = 1'b0;
    if (model_checks < cycles) fail("model compared too few cycles");
    promote = '0;
    irq_en  = '1;
    clear_all();
  endtask

  task automatic test_tick();
    glb_cfg.tick_div = 16'd5;
    step(30);
    tick_cycles.delete();
    step(40);
    if (tick_cycles.size() != 8)
      fail($sformatf("%0d ticks in 40 cycles, expected 8", tick_cycles.size()));
    for (int i = 1; i < tick_cycles.size(); i++) begin
      if (tick_cycles[i] - tick_cycles[i-1] != 5) fail("tick period is not 5");
    end
  endtask

  task automatic test_injection();
    int since;
    inj_arm   = 1'b1;
    inj_point = INJ_REQ;
    inj_bit   = 9'd77;
    #0.1;
    if (!inj.armed || inj.point != INJ_REQ || !inj_armed) fail("arm not passed on in its cycle");
    step();
    inj_arm = 1'b0;
    step();
    if (!inj_armed || !inj.armed || inj.point != INJ_REQ || inj.bit_idx != 9'd77)
      fail("injection not armed");
    step(5);
    if (!inj_armed) fail("armed state lost without a fire");
    inj_fire[3] = 1'b1;
    step();
    inj_fire = '0;
    step();
    if (inj_armed || inj.armed) fail("fire did not disarm");
    // a fire in the cycle of the arm request consumes it
    inj_arm = 1'b1;
    inj_point = INJ_SNP;
    inj_fire[5] = 1'b1;
    step();
    inj_arm  = 1'b0;
    inj_fire = '0;
    #0.1;
    if (inj_armed) fail("fire in the arm cycle did not consume the arm");
    // a late fire report in the cycle of a new arm belongs to the old arm
    inj_arm   = 1'b1;
    inj_point = INJ_R;
    inj_bit   = 9'd5;
    step();
    inj_arm = 1'b0;
    step(2);
    inj_fire[3] = 1'b1;
    inj_arm = 1'b1;
    inj_point = INJ_B;
    inj_bit = 9'd1;
    step();
    inj_fire = '0;
    inj_arm  = 1'b0;
    #0.1;
    if (!inj_armed || !inj.armed || inj.point != INJ_B || inj.bit_idx != 9'd1)
      fail("arm written with the late fire report of the previous arm was lost");
    step(3);
    if (!inj_armed) fail("arm after a late fire report lost without a fire");
    inj_fire[1] = 1'b1;
    step();
    inj_fire = '0;
    #0.1;
    if (inj_armed || inj.armed) fail("late fire of the new arm did not disarm");
    // forced timeout on the next tick
    event_log_cycle.delete();
    event_log_code.delete();
    inj_arm   = 1'b1;
    inj_point = INJ_TMO;
    inj_bit   = 9'd42;
    step();
    inj_arm = 1'b0;
    step(12);
    if (inj_armed) fail("forced timeout still armed after a tick");
    if (!status[FC_TO_GRANT] || !fault_fatal) fail("forced timeout not reported as fatal");
    if (first.code != FC_TO_GRANT || first.index != 8'd42) fail("forced timeout record wrong");
    clear_all();
  endtask

  task automatic wrline(input int dom, input int seq, input int slot, input logic ordered = 1'b1);
    obs_wrline = '{
        valid: 1'b1,
        ordered: ordered,
        domain: 6'(dom),
        seq: 8'(seq),
        txn: 8'(slot),
        err: 1'b0
    };
    step();
    obs_wrline = '0;
  endtask

  task automatic wack(input int dom, input int seq, input int slot);
    obs_wack = '{
        valid: 1'b1,
        ordered: 1'b0,
        domain: 6'(dom),
        seq: 8'(seq),
        txn: 8'(slot),
        err: 1'b0
    };
    step();
    obs_wack = '0;
  endtask

  task automatic bresp(input int slot);
    obs_b = '{valid: 1'b1, ordered: 1'b0, domain: '0, seq: '0, txn: 8'(slot), err: 1'b0};
    step();
    obs_b = '0;
  endtask

  task automatic expect_wdog(input string what, input int index, input int since);
    step(4);
    if (!status[FC_WDOG]) fail({what, ": no FC_WDOG"});
    else if (first.code != FC_WDOG || first.index != 8'(index))
      fail($sformatf("%s: record %0d/%0d", what, first.code, first.index));
    if (event_log_cycle.size() == 0 || event_log_cycle[$] - since > 8) fail({what, ": event late"});
    clear_all();
  endtask

  task automatic expect_clean(input string what);
    step(4);
    if (status != 0) fail($sformatf("%s: status %h", what, status));
    clear_all();
  endtask

  task automatic test_watchdog();
    int since;
    // in-order traffic on two domains, sequence numbers starting anywhere and wrapping
    wrline(3, 254, 10);
    wrline(3, 255, 10);
    wrline(9, 17, 11);
    wrline(3, 0, 12);
    wack(3, 254, 10);
    wrline(9, 18, 11);
    wack(3, 255, 10);
    wack(9, 17, 11);
    wack(3, 0, 12);
    bresp(10);
    wack(9, 18, 11);
    bresp(11);
    bresp(12);
    // relaxed lines are not checked for order
    wrline(20, 5, 30, 1'b0);
    wrline(20, 2, 30, 1'b0);
    wack(20, 2, 30);
    wack(20, 5, 30);
    bresp(30);
    // the last ack and its B in one cycle
    wrline(11, 90, 50);
    obs_wack = '{
        valid: 1'b1,
        ordered: 1'b0,
        domain: 6'd11,
        seq: 8'd90,
        txn: 8'd50,
        err: 1'b0
    };
    obs_b = '{valid: 1'b1, ordered: 1'b0, domain: '0, seq: '0, txn: 8'd50, err: 1'b0};
    step();
    obs_wack = '0;
    obs_b = '0;
    expect_clean("in-order traffic");
    // a skipped sequence number
    wrline(3, 1, 13);
    since = cycle;
    wrline(3, 3, 13);
    expect_wdog("skipped sequence", 3, since);
    // acks out of order
    wrline(3, 4, 14);
    wrline(3, 5, 14);
    since = cycle;
    wack(3, 5, 14);
    expect_wdog("ack out of order", 3, since);
    // domain 5: ack ahead of any commit
    wrline(5, 40, 15);
    wack(5, 40, 15);
    since = cycle;
    wack(5, 41, 15);
    expect_wdog("ack ahead of commit", 5, since);
    // B with a write-line still unacknowledged
    wrline(7, 60, 40);
    wrline(7, 61, 40);
    wack(7, 60, 40);
    since = cycle;
    bresp(40);
    expect_wdog("B before ack", 40, since);
    wack(7, 61, 40);
    expect_clean("late ack after cleared slot");
    // injected sequence error on the next checked write-line
    inj_arm   = 1'b1;
    inj_point = INJ_WDOG;
    inj_bit   = 9'd2;
    step();
    inj_arm = 1'b0;
    wrline(8, 62, 41);
    if (!inj_armed) fail("watchdog injection fired on the first line of a domain");
    since = cycle;
    wrline(8, 63, 41);
    if (inj_armed) fail("watchdog injection not fired");
    expect_wdog("injected sequence error", 8, since);
    // the true sequence number is kept, so the next line is clean
    wrline(8, 64, 41);
    wack(8, 62, 41);
    wack(8, 63, 41);
    wack(8, 64, 41);
    bresp(41);
    expect_clean("after injection");
  endtask

  task automatic merge(input int trk, input int old_slot, input int new_slot);
    obs_merge = '{valid: 1'b1, trk: 6'(trk), old_slot: 7'(old_slot), new_slot: 7'(new_slot)};
    step();
    obs_merge = '0;
  endtask

  // A burst whose line was merged into a newer burst's tracker has no write-line of its own, so its
  // B must wait for the ack of the newer slot's next write-line.
  task automatic test_watchdog_merge();
    int since;
    // B of the merged slot after the ack, and in the cycle of the ack
    merge(5, 20, 21);
    wrline(40, 10, 21);
    wack(40, 10, 21);
    bresp(20);
    bresp(21);
    merge(5, 22, 23);
    wrline(40, 11, 23);
    obs_wack = '{valid: 1'b1, ordered: 1'b0, domain: 6'd40, seq: 8'd11, txn: 8'd23, err: 1'b0};
    obs_b = '{valid: 1'b1, ordered: 1'b0, domain: '0, seq: '0, txn: 8'd22, err: 1'b0};
    step();
    obs_wack = '0;
    obs_b = '0;
    bresp(23);
    expect_clean("merged slot answered after its line's ack");
    // B of the merged slot while its line's write-line is unacknowledged
    merge(6, 24, 25);
    step(3);
    wrline(40, 12, 25);
    since = cycle;
    bresp(24);
    expect_wdog("merged slot answered before its line's ack", 24, since);
    wack(40, 12, 25);
    bresp(25);
    expect_clean("newer slot after the merged slot's fault");
    // the newer slot had a write-line of its own outstanding before the merged one
    wrline(41, 40, 26);
    merge(7, 27, 26);
    wrline(41, 41, 26);
    wack(41, 40, 26);
    since = cycle;
    bresp(27);
    expect_wdog("merged slot answered between the newer slot's acks", 27, since);
    wack(41, 41, 26);
    bresp(26);
    expect_clean("newer slot with two lines");
    // a third burst merges into the same tracker, so the wait passes on to its slot
    merge(8, 30, 31);
    merge(8, 31, 32);
    wrline(42, 50, 32);
    since = cycle;
    bresp(30);
    expect_wdog("twice merged slot answered before the ack", 30, since);
    wack(42, 50, 32);
    bresp(31);
    bresp(32);
    expect_clean("twice merged slots after the ack");
    // a merge into another tracker of the newer slot does not move the wait
    merge(9, 33, 34);
    merge(10, 34, 35);
    wrline(42, 51, 34);
    wack(42, 51, 34);
    bresp(33);
    wrline(42, 52, 35);
    wack(42, 52, 35);
    bresp(34);
    bresp(35);
    expect_clean("merge into another tracker of the newer slot");
    // the merged line ends unwritten: the newer slot's B ends the wait, and its reuse is not tied
    merge(11, 36, 37);
    bresp(37);
    wrline(42, 53, 37);
    bresp(36);
    wack(42, 53, 37);
    bresp(37);
    expect_clean("merged line ended unwritten");
  endtask

  // Random write-lines, write-acks and B responses over eight domains, mostly legal, with
  // planted skips, swapped acks and early B responses. The expected FC_WDOG events come from
  // the watchdog rules kept here, and are compared with the events at the fault pins in order.
  typedef struct {
    int seq;
    int slot;
  } line_t;

  int m_started[64];
  int m_commit[64];
  int m_ack[64];
  int m_slot_cnt[96];
  int exp_wdog[$];
  int got_wdog[$];
  int got_cyc[$];
  int exp_cyc[$];
  logic wdog_watch = 1'b0;

  always @(posedge clk) begin
    if (wdog_watch && fault_event && fault_code == FC_WDOG) begin
      // status is cleared every cycle here, which also blanks first_o, so read the record itself
      got_wdog.push_back(int'(dut.first_q.index));
      got_cyc.push_back(cycle);
    end
  end

  task automatic test_watchdog_random(input int cycles);
    line_t sent[8][$];  // write-lines of a domain awaiting their ack, in send order
    int next_seq[8];
    int burst_slot[8];
    int burst_lines[8];
    int slot_open[96];  // lines of the burst still to be acknowledged, or -1 when idle
    int closed[$];  // slots whose last line has been sent
    int planted = 0;
    for (int d = 0; d < 8; d++) begin
      next_seq[d] = $urandom_range(0, 255);
      burst_slot[d] = 60 + 4 * d;
      burst_lines[d] = 0;
    end
    for (int i = 0; i < 96; i++) slot_open[i] = -1;
    for (int i = 0; i < 64; i++) begin
      m_started[i] = 0;
      m_commit[i] = 0;
      m_ack[i] = 0;
    end
    for (int i = 0; i < 96; i++) m_slot_cnt[i] = 0;
    // the domains and slots used here start clean in the watchdog
    // an unordered write-line takes a domain out of the ordered checks until its next start
    for (int d = 0; d < 8; d++) begin
      wrline(d, 0, 0, 1'b0);
    end
    bresp(0);
    for (int i = 60; i < 92; i++) bresp(i);
    clear_all();
    exp_wdog.delete();
    got_wdog.delete();
    wdog_watch = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      int wl_dom = -1;
      int wa_dom = -1;
      int b_slot = -1;
      int wl_seq, wl_slot, wa_seq, wa_slot;
      logic viol_wl, viol_wa, viol_b;
      // pick the events of this cycle
      if ($urandom_range(0, 99) < 45) wl_dom = $urandom_range(0, 7);
      if ($urandom_range(0, 99) < 45) begin
        int d = $urandom_range(0, 7);
        if (sent[d].size() > 0 && d != wl_dom) wa_dom = d;
      end
      if (closed.size() > 0 && $urandom_range(0, 99) < 30) begin
        int k = $urandom_range(0, closed.size() - 1);
        if (slot_open[closed[k]] == 0 || $urandom_range(0, 99) < 3) begin
          b_slot = closed[k];
          closed.delete(k);
        end
      end
      if (wl_dom >= 0) begin
        if (burst_lines[wl_dom] == 0) begin
          // open a new burst on the next free slot of this domain
          for (int k = 0; k < 4; k++) begin
            int cand = 60 + 4 * wl_dom + k;
            if (slot_open[cand] < 0 && cand != b_slot) begin
              burst_slot[wl_dom] = cand;
              slot_open[cand] = 0;
              burst_lines[wl_dom] = $urandom_range(1, 4);
              break;
            end
          end
        end
        if (burst_lines[wl_dom] == 0) wl_dom = -1;
      end
      if (wl_dom >= 0) begin
        wl_seq = next_seq[wl_dom];
        if ($urandom_range(0, 99) < 2) begin
          wl_seq = (wl_seq + 1) % 256;
          planted++;
        end
        next_seq[wl_dom] = (wl_seq + 1) % 256;
        wl_slot = burst_slot[wl_dom];
        slot_open[wl_slot]++;
        burst_lines[wl_dom]--;
        sent[wl_dom].push_back('{wl_seq, wl_slot});
        if (burst_lines[wl_dom] == 0) closed.push_back(wl_slot);
      end
      if (wa_dom >= 0) begin
        int pick = 0;
        if (sent[wa_dom].size() > 1 && $urandom_range(0, 99) < 2) begin
          pick = 1;
          planted++;
        end
        wa_seq  = sent[wa_dom][pick].seq;
        wa_slot = sent[wa_dom][pick].slot;
        sent[wa_dom].delete(pick);
        slot_open[wa_slot]--;
      end
      if (b_slot >= 0) begin
        if (slot_open[b_slot] != 0) planted++;
        slot_open[b_slot] = -1;
      end
      // watchdog rules on the state before this cycle
      viol_wl = 1'b0;
      viol_wa = 1'b0;
      viol_b  = 1'b0;
      if (wl_dom >= 0 && m_started[wl_dom] != 0) viol_wl = (wl_seq != (m_commit[wl_dom] + 1) % 256);
      if (wa_dom >= 0 && m_started[wa_dom] != 0)
        viol_wa = (wa_seq != (m_ack[wa_dom] + 1) % 256) || (m_ack[wa_dom] == m_commit[wa_dom]);
      if (b_slot >= 0) begin
        int left = m_slot_cnt[b_slot];
        if (wa_dom >= 0 && wa_slot == b_slot && left > 0) left--;
        viol_b = (left != 0);
      end
      if (viol_wl || viol_wa || viol_b) exp_cyc.push_back(cycle);
      if (viol_wl) exp_wdog.push_back(wl_dom);
      else if (viol_wa) exp_wdog.push_back(wa_dom);
      else if (viol_b) exp_wdog.push_back(b_slot);
      // state after this cycle
      if (wa_dom >= 0) begin
        if (m_started[wa_dom] != 0) m_ack[wa_dom] = wa_seq;
        if (m_slot_cnt[wa_slot] > 0) m_slot_cnt[wa_slot]--;
      end
      if (wl_dom >= 0) begin
        if (m_started[wl_dom] == 0) m_ack[wl_dom] = (wl_seq + 255) % 256;
        m_started[wl_dom] = 1;
        m_commit[wl_dom]  = wl_seq;
        m_slot_cnt[wl_slot]++;
      end
      if (b_slot >= 0) m_slot_cnt[b_slot] = 0;
      // drive
      obs_wrline = '0;
      obs_wack = '0;
      obs_b = '0;
      if (wl_dom >= 0)
        obs_wrline = '{
            valid: 1'b1,
            ordered: 1'b1,
            domain: 6'(wl_dom),
            seq: 8'(wl_seq),
            txn: 8'(wl_slot),
            err: 1'b0
        };
      if (wa_dom >= 0)
        obs_wack = '{
            valid: 1'b1,
            ordered: 1'b0,
            domain: 6'(wa_dom),
            seq: 8'(wa_seq),
            txn: 8'(wa_slot),
            err: 1'b0
        };
      if (b_slot >= 0)
        obs_b = '{
            valid: 1'b1,
            ordered: 1'b0,
            domain: '0,
            seq: '0,
            txn: 8'(b_slot),
            err: 1'b0
        };
      // first holds the newest code only while it is the first fault, so clear every cycle
      status_clr = '1;
      step();
    end
    obs_wrline = '0;
    obs_wack = '0;
    obs_b = '0;
    step(4);
    status_clr = '0;
    wdog_watch = 1'b0;
    if (planted < 5) fail($sformatf("only %0d violations planted", planted));
    if (exp_wdog.size() < 5) fail($sformatf("only %0d watchdog faults expected", exp_wdog.size()));
    if (got_wdog.size() != exp_wdog.size())
      fail($sformatf("%0d watchdog faults seen, %0d expected", got_wdog.size(), exp_wdog.size()));
    foreach (exp_wdog[i]) begin
      if (i < got_wdog.size() && got_wdog[i] != exp_wdog[i])
        fail($sformatf(
             "watchdog fault %0d has index %0d at %0d, expected %0d from %0d",
             i,
             got_wdog[i],
             got_cyc[i],
             exp_wdog[i],
             exp_cyc[i]
             ));
    end
    $display("watchdog random: %0d planted, %0d faults expected, %0d seen", planted,
             exp_wdog.size(), got_wdog.size());
    clear_all();
  endtask

  // Once a forced end is seen, lost write-acks are expected, so only the write-line order is
  // still reported. A B that leaves one cycle before the forced-end fault arrives is covered too.
  task automatic test_watchdog_after_forced_end();
    int since;
    wrline(12, 30, 70);
    wrline(12, 31, 70);
    wrline(13, 40, 71);
    wrline(13, 41, 71);
    // a B with its lines unacknowledged, one cycle before FC_LINK_LOST reaches the unit
    obs_b = '{valid: 1'b1, ordered: 1'b0, domain: '0, seq: '0, txn: 8'd70, err: 1'b1};
    step();
    obs_b = '0;
    fault_in[6] = make_fault(FC_LINK_LOST, 0);
    step();
    fault_in[6] = '0;
    step(4);
    if (!forced_end) fail("forced end not set by FC_LINK_LOST");
    if (status[FC_WDOG]) fail("B after a lost link reported as a watchdog fault");
    // an ack that skips a lost one, and a second early B, stay quiet
    wack(13, 41, 71);
    bresp(71);
    step(4);
    if (status[FC_WDOG]) fail("ack or B check reported after a forced end");
    clear_all();
    // the write-line order is still checked
    since = cycle;
    wrline(12, 35, 72);
    expect_wdog("write-line skip after a forced end", 12, since);
  endtask

  initial begin
    idle();
    glb_cfg = '0;
    glb_cfg.tick_div = 16'd4;
    glb_cfg.timeout_limit = TimeoutReset;
    glb_cfg.retry_max = RetryMaxReset;
    glb_cfg.flush_limit = FlushLimitReset;
    promote = '0;
    irq_en = '1;
    step(3);
    if (fault_event || fault_fatal || fault_irq || tick || inj_armed)
      fail("outputs active in reset");
    rst_n = 1'b1;
    step(2);
    test_collection();
    test_random(3000);
    test_tick();
    test_injection();
    // the forced end from the collection tests is sticky until reset
    rst_n = 1'b0;
    step(3);
    if (forced_end || status != 0 || inj_armed) fail("state kept through reset");
    rst_n = 1'b1;
    step(2);
    test_watchdog();
    test_watchdog_random(4000);
    test_watchdog_merge();
    test_watchdog_after_forced_end();
    step(5);
    if (cycle < 3000) fail($sformatf("only %0d cycles ran", cycle));
    if (errors == 0) $display("tb_safety: 1 passed, 0 failed");
    else $display("tb_safety: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
