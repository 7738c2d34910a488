// Controller sequences on the four-port variant: transfers, flushes, safe state and resume.
module tb_ctrl;
  import ckb_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned LinkDelay = 3;  // cycles from link_en to link_up in the fabric model

  // Reset values of the per-port configuration as the register map gives them
  localparam logic [31:0] QosResetWord = 32'h1018_30C1;
  localparam logic [31:0] QosResetOneWord = 32'h4060_C301;

  logic clk;
  logic rst_ni;
  int   errors;

  initial begin
    clk = 1'b0;
    rst_ni = 1'b0;
  end
  always #5 clk = ~clk;

  // DUT
  ckb_port_cfg_t [NumPorts-1:0] shadow_cfg;
  logic [NumPorts-1:0] shadow_written;
  logic [NumPorts-1:0] shadow_taken;
  ckb_glb_cfg_t glb_cfg;
  logic apply;
  logic flush;
  logic resume;
  ckb_state_e state;
  ckb_apply_e apply_status;
  ckb_port_cfg_t [NumPorts-1:0] active_cfg;
  logic [NumPorts-1:0] accept_en;
  logic safe;
  logic flush_active;
  logic flush_force;
  logic [NumPorts-1:0] fe_idle;
  logic [NumPorts-1:0] wr_port_idle;
  logic [NumPorts-1:0] rd_port_idle;
  logic wr_flush_done;
  logic rd_flush_done;
  logic link_en;
  logic link_up;
  logic fatal;
  logic forced_end;
  ckb_fault_t fault;

  ckb_ctrl #(
      .NumPorts(NumPorts)
  ) u_ctrl (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .shadow_cfg_i(shadow_cfg),
      .shadow_written_i(shadow_written),
      .shadow_taken_o(shadow_taken),
      .glb_cfg_i(glb_cfg),
      .apply_i(apply),
      .flush_i(flush),
      .resume_i(resume),
      .state_o(state),
      .apply_status_o(apply_status),
      .active_cfg_o(active_cfg),
      .accept_en_o(accept_en),
      .safe_o(safe),
      .flush_o(flush_active),
      .flush_force_o(flush_force),
      .fe_idle_i(fe_idle),
      .wr_port_idle_i(wr_port_idle),
      .rd_port_idle_i(rd_port_idle),
      .wr_flush_done_i(wr_flush_done),
      .rd_flush_done_i(rd_flush_done),
      .link_en_o(link_en),
      .link_up_i(link_up),
      .fatal_i(fatal),
      .forced_end_i(forced_end),
      .fault_o(fault)
  );

  // One-port variant, for its reset values
  ckb_state_e state_one;
  ckb_apply_e apply_status_one;
  ckb_port_cfg_t [0:0] active_cfg_one;
  logic accept_en_one;
  logic link_en_one;

  ckb_ctrl #(
      .NumPorts(1)
  ) u_ctrl_one (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .shadow_cfg_i(shadow_cfg[0:0]),
      .shadow_written_i(1'b0),
      .shadow_taken_o(),
      .glb_cfg_i(glb_cfg),
      .apply_i(1'b0),
      .flush_i(1'b0),
      .resume_i(1'b0),
      .state_o(state_one),
      .apply_status_o(apply_status_one),
      .active_cfg_o(active_cfg_one),
      .accept_en_o(accept_en_one),
      .safe_o(),
      .flush_o(),
      .flush_force_o(),
      .fe_idle_i(1'b1),
      .wr_port_idle_i(1'b1),
      .rd_port_idle_i(1'b1),
      .wr_flush_done_i(1'b1),
      .rd_flush_done_i(1'b1),
      .link_en_o(link_en_one),
      .link_up_i(link_up),
      .fatal_i(1'b0),
      .forced_end_i(1'b0),
      .fault_o()
  );

  // REGISTER AND FABRIC MODELS
  // The written flags follow the register block: a shadow write sets one, a transfer clears it.
  logic [NumPorts-1:0] write_port;
  ckb_port_cfg_t [NumPorts-1:0] write_data;
  logic [LinkDelay-1:0] link_pipe;
  int taken_pulses[NumPorts];
  int fault_pulses;
  int link_low_cycles;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_written <= '0;
      link_pipe <= '0;
      for (int p = 0; p < NumPorts; p++) shadow_cfg[p] <= reset_cfg();
    end else begin
      shadow_written <= (shadow_written & ~shadow_taken) | write_port;
      for (int p = 0; p < NumPorts; p++) begin
        if (write_port[p]) shadow_cfg[p] <= write_data[p];
      end
      link_pipe <= {link_pipe[LinkDelay-2:0], link_en};
    end
  end
  assign link_up = link_pipe[LinkDelay-1];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (shadow_taken[p]) taken_pulses[p]++;
    end
    if (rst_ni && fault.valid) fault_pulses++;
    if (rst_ni && !link_en) link_low_cycles++;
  end

  function automatic ckb_port_cfg_t reset_cfg(logic [31:0] qos_word = QosResetWord);
    ckb_port_cfg_t cfg;
    cfg = '0;
    cfg.dmode = DMODE_PER_ID;
    {cfg.qos.rd_slot_cap, cfg.qos.wr_slot_cap, cfg.qos.rd_trk_cap, cfg.qos.wr_trk_cap,
     cfg.qos.weight} = {
      qos_word[30:24], qos_word[22:16], qos_word[15:10], qos_word[9:4], qos_word[3:0]
    };
    cfg.win[0].en = 1'b1;
    cfg.win[0].size_log2 = 6'd40;
    return cfg;
  endfunction

  function automatic ckb_port_cfg_t test_cfg(int seed);
    ckb_port_cfg_t cfg;
    cfg = reset_cfg();
    cfg.dmode = (seed % 2) ? DMODE_RELAXED : DMODE_PER_PORT;
    cfg.qos.weight = 4'(seed + 2);
    cfg.win[1].en = 1'b1;
    cfg.win[1].size_log2 = 6'd20;
    cfg.win[1].base = 28'(seed * 256);
    cfg.win[1].target = 28'(seed * 4096 + 1);
    return cfg;
  endfunction

  // CHECK HELPERS
  task automatic expect_true(input logic condition, input string what);
    if (condition !== 1'b1) begin
      $error("%s (state %s, apply %s)", what, state.name(), apply_status.name());
      errors++;
    end
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
    #1;
  endtask

  task automatic write_shadow(input int port, input ckb_port_cfg_t cfg);
    @(negedge clk);
    write_data[port] = cfg;
    write_port[port] = 1'b1;
    @(negedge clk);
    write_port = '0;
  endtask

  task automatic set_busy(input int port, input logic busy);
    @(negedge clk);
    fe_idle[port] = !busy;
    wr_port_idle[port] = !busy;
    rd_port_idle[port] = !busy;
  endtask

  task automatic wait_state(input ckb_state_e target, input int limit = 200);
    int count;
    count = 0;
    while ((state != target) && (count < limit)) begin
      cycles(1);
      count++;
    end
    expect_true(state == target, $sformatf("state reaches %s", target.name()));
  endtask

  task automatic clear_taken();
    foreach (taken_pulses[p]) taken_pulses[p] = 0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_ni = 1'b0;
    apply = 1'b0;
    flush = 1'b0;
    resume = 1'b0;
    fatal = 1'b0;
    forced_end = 1'b0;
    write_port = '0;
    fe_idle = '1;
    wr_port_idle = '1;
    rd_port_idle = '1;
    wr_flush_done = 1'b1;
    rd_flush_done = 1'b1;
    glb_cfg = '{
        retry_max: 4'd4,
        flush_limit: 16'd1024,
        timeout_limit: 8'd64,
        tick_div: 16'd256
    };
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    #1;
    clear_taken();
    fault_pulses = 0;
    link_low_cycles = 0;
  endtask

  // SEQUENCES
  task automatic check_reset_state();
    expect_true(state == STATE_RUN, "reset state RUN");
    expect_true(apply_status == APPLY_IDLE, "reset apply status IDLE");
    expect_true(accept_en == '1 && !safe && !flush_active && !flush_force && link_en,
                "reset outputs");
    for (int p = 0; p < NumPorts; p++) begin
      expect_true(active_cfg[p] == reset_cfg(), $sformatf("active configuration %0d reset", p));
    end
    expect_true(
        state_one == STATE_RUN && apply_status_one == APPLY_IDLE && accept_en_one && link_en_one,
        "one-port reset outputs");
    expect_true(active_cfg_one[0] == reset_cfg(QosResetOneWord),
                "one-port active configuration reset");
  endtask

  task automatic apply_idle();
    ckb_port_cfg_t cfg;
    cfg = test_cfg(1);
    clear_taken();
    set_busy(1, 1'b1);
    write_shadow(1, cfg);
    pulse(apply);
    cycles(1);
    expect_true(apply_status == APPLY_BUSY, "apply starts");
    expect_true(accept_en == 4'b1101, "only the written port is closed");
    cycles(30);
    expect_true(active_cfg[1] == reset_cfg() && taken_pulses[1] == 0,
                "no copy while the port is busy");
    set_busy(1, 1'b0);
    cycles(8);
    expect_true(apply_status == APPLY_DONE, "apply done");
    expect_true(active_cfg[1] == cfg, "port 1 copied");
    expect_true(active_cfg[0] == reset_cfg() && active_cfg[2] == reset_cfg(),
                "other ports untouched");
    expect_true(taken_pulses[1] == 1 && taken_pulses[0] + taken_pulses[2] + taken_pulses[3] == 0,
                "one taken pulse for port 1 only");
    expect_true(accept_en == '1 && shadow_written == '0, "port reopened and flag cleared");

    // Each idle source alone holds the transfer
    for (int source = 0; source < 3; source++) begin
      write_shadow(3, test_cfg(10 + source));
      @(negedge clk);
      fe_idle[3] = (source != 0);
      wr_port_idle[3] = (source != 1);
      rd_port_idle[3] = (source != 2);
      pulse(apply);
      cycles(20);
      expect_true(apply_status == APPLY_BUSY && active_cfg[3] != test_cfg(10 + source), $sformatf(
                  "idle source %0d holds the copy", source));
      set_busy(3, 1'b0);
      cycles(8);
      expect_true(apply_status == APPLY_DONE && active_cfg[3] == test_cfg(10 + source), $sformatf(
                  "copy once idle source %0d is high", source));
    end

    // Nothing written
    pulse(apply);
    cycles(2);
    expect_true(apply_status == APPLY_DONE && accept_en == '1, "empty apply is done at once");
  endtask

  task automatic apply_busy();
    ckb_port_cfg_t cfg0;
    ckb_port_cfg_t cfg2;
    cfg0 = test_cfg(2);
    cfg2 = test_cfg(3);
    clear_taken();
    set_busy(0, 1'b1);
    write_shadow(0, cfg0);
    pulse(apply);
    cycles(5);
    write_shadow(2, cfg2);
    set_busy(2, 1'b1);
    pulse(apply);
    cycles(1);
    expect_true(apply_status == APPLY_BUSY && accept_en == 4'b1010,
                "second apply joins port 2 to the transfer");
    set_busy(0, 1'b0);
    cycles(10);
    expect_true(active_cfg[0] == reset_cfg(), "no port copied before every port is idle");
    set_busy(2, 1'b0);
    cycles(8);
    expect_true(apply_status == APPLY_DONE && active_cfg[0] == cfg0 && active_cfg[2] == cfg2,
                "both ports copied");
    expect_true(taken_pulses[0] == 1 && taken_pulses[2] == 1, "one taken pulse per port");

    // Shadow written in the copy cycle keeps its flag
    write_shadow(3, test_cfg(4));
    set_busy(3, 1'b1);
    pulse(apply);
    cycles(6);
    @(negedge clk);
    fe_idle[3] = 1'b1;
    wr_port_idle[3] = 1'b1;
    rd_port_idle[3] = 1'b1;
    write_data[3] = test_cfg(5);
    write_port[3] = 1'b1;
    @(negedge clk);
    write_port = '0;
    #1;
    expect_true(active_cfg[3] == test_cfg(4), "copy takes the shadow before the write");
    expect_true(shadow_written[3] == 1'b1, "a write in the copy cycle keeps its flag");
    pulse(apply);
    cycles(8);
    expect_true(active_cfg[3] == test_cfg(5) && shadow_written == '0, "next apply takes it");
  endtask

  task automatic apply_in_flush();
    ckb_port_cfg_t saved[NumPorts];
    for (int p = 0; p < NumPorts; p++) saved[p] = active_cfg[p];
    clear_taken();
    write_shadow(1, test_cfg(6));
    wr_flush_done = 1'b0;
    pulse(flush);
    cycles(1);
    expect_true(state == STATE_FLUSH && accept_en == '0 && flush_active && !safe,
                "flush closes every port");
    pulse(apply);
    cycles(2);
    expect_true(apply_status == APPLY_REJECTED, "apply rejected in flush");
    wr_flush_done = 1'b1;
    wait_state(STATE_SAFE);
    expect_true(accept_en == '1 && safe && flush_active, "safe state reopens with safe high");
    pulse(apply);
    cycles(10);
    expect_true(apply_status == APPLY_REJECTED, "apply rejected in safe state");
    for (int p = 0; p < NumPorts; p++) begin
      expect_true(active_cfg[p] == saved[p], "rejected apply changes nothing");
    end
    expect_true(shadow_written == 4'b0010 && taken_pulses[1] == 0, "written flag kept");
    pulse(resume);
    cycles(1);
    expect_true(state == STATE_RUN && !safe && !flush_active && !flush_force && accept_en == '1,
                "resume returns to RUN");
    pulse(apply);
    cycles(8);
    expect_true(apply_status == APPLY_DONE && active_cfg[1] == test_cfg(6),
                "apply after resume copies");
  endtask

  task automatic flush_in_apply();
    ckb_port_cfg_t saved;
    saved = active_cfg[2];
    clear_taken();
    set_busy(2, 1'b1);
    write_shadow(2, test_cfg(7));
    pulse(apply);
    cycles(3);
    expect_true(apply_status == APPLY_BUSY, "transfer running");
    set_busy(2, 1'b0);
    fatal = 1'b1;
    cycles(2);
    expect_true(apply_status == APPLY_ABORTED && state == STATE_FLUSH, "fatal aborts the transfer");
    cycles(10);
    expect_true(active_cfg[2] == saved && taken_pulses[2] == 0, "aborted transfer copied nothing");
    expect_true(shadow_written[2] == 1'b1, "aborted port keeps its written flag");
    wait_state(STATE_SAFE);
    pulse(resume);
    cycles(3);
    expect_true(state == STATE_SAFE, "resume refused while fatal");
    @(negedge clk);
    fatal = 1'b0;
    pulse(resume);
    cycles(1);
    expect_true(state == STATE_RUN, "resume after the fault clears");
    pulse(apply);
    cycles(8);
    expect_true(active_cfg[2] == test_cfg(7), "transfer repeated after resume");
  endtask

  task automatic apply_with_flush();
    ckb_port_cfg_t saved;
    saved = active_cfg[0];
    write_shadow(0, test_cfg(8));
    set_busy(0, 1'b1);
    pulse(apply);
    cycles(2);
    expect_true(apply_status == APPLY_BUSY, "transfer running before apply with flush");
    @(negedge clk);
    apply = 1'b1;
    flush = 1'b1;
    @(negedge clk);
    apply = 1'b0;
    flush = 1'b0;
    #1;
    expect_true(apply_status == APPLY_REJECTED && state == STATE_FLUSH,
                "apply in the cycle a flush starts is rejected");
    set_busy(0, 1'b0);
    wait_state(STATE_SAFE);
    expect_true(active_cfg[0] == saved && shadow_written[0], "nothing copied");
    pulse(resume);
    cycles(1);
    pulse(apply);
    cycles(8);
    expect_true(apply_status == APPLY_DONE && active_cfg[0] == test_cfg(8), "copied after resume");
  endtask

  task automatic flush_limit();
    int count;
    int low_before;
    glb_cfg.flush_limit = 16'd20;
    wr_flush_done = 1'b0;
    pulse(flush);
    count = 0;
    while (!flush_force && count < 100) begin
      cycles(1);
      count++;
    end
    expect_true(count == 20, $sformatf("flush_force after %0d cycles of FLUSH", count));
    expect_true(state == STATE_FLUSH, "force raised during the flush");
    @(negedge clk);
    wr_flush_done = 1'b1;
    wait_state(STATE_SAFE);
    expect_true(flush_force && flush_active, "force and flush held in the safe state");
    low_before = link_low_cycles;
    cycles(40);
    expect_true(link_low_cycles - low_before >= 8, "link restarted after a forced flush end");
    pulse(resume);
    cycles(3);
    expect_true(state == STATE_SAFE && flush_force, "resume refused after a forced flush end");
    glb_cfg.flush_limit = 16'd1024;
  endtask

  task automatic flush_in_time();
    int low_before;
    wr_flush_done = 1'b0;
    pulse(flush);
    cycles(30);
    @(negedge clk);
    wr_flush_done = 1'b1;
    low_before = link_low_cycles;
    wait_state(STATE_SAFE);
    cycles(20);
    expect_true(!flush_force && link_low_cycles == low_before,
                "no force and no link restart for a flush within its limit");
    pulse(resume);
    cycles(1);
    expect_true(state == STATE_RUN && !flush_active, "resume after a flush within its limit");
  endtask

  task automatic forced_end_refuses_resume();
    int low_before;
    rd_flush_done = 1'b0;
    fatal = 1'b1;
    cycles(4);
    forced_end = 1'b1;
    cycles(4);
    expect_true(link_en, "link kept until the flush completes");
    fatal = 1'b0;
    low_before = link_low_cycles;
    @(negedge clk);
    rd_flush_done = 1'b1;
    wait_state(STATE_SAFE);
    cycles(40);
    expect_true(link_low_cycles - low_before >= 8, "link request dropped after the flush");
    expect_true(link_en && link_up, "link brought back up");
    pulse(resume);
    cycles(5);
    expect_true(state == STATE_SAFE && safe, "resume refused after a forced end");
    @(negedge clk);
    forced_end = 1'b0;
    pulse(resume);
    cycles(5);
    expect_true(state == STATE_SAFE, "resume refused until reset");
    pulse(apply);
    cycles(2);
    expect_true(apply_status == APPLY_REJECTED, "apply rejected after a forced end");

    // A further forced end in the safe state restarts the link again
    low_before = link_low_cycles;
    forced_end = 1'b1;
    cycles(40);
    expect_true(link_low_cycles - low_before >= 8, "forced end in safe state restarts the link");
  endtask

  task automatic impossible_state();
    fault_pulses = 0;
    @(negedge clk);
    force u_ctrl.state_q = ckb_state_e'(2'd3);
    @(negedge clk);
    release u_ctrl.state_q;
    cycles(3);
    expect_true(fault_pulses >= 1, "impossible state reported");
    expect_true(state == STATE_FLUSH || state == STATE_SAFE, "impossible state leads to a flush");

    // Impossible apply status
    fault_pulses = 0;
    @(negedge clk);
    force u_ctrl.apply_q = ckb_apply_e'(3'd7);
    @(negedge clk);
    release u_ctrl.apply_q;
    cycles(3);
    expect_true(fault_pulses >= 1 && apply_status == APPLY_IDLE,
                "impossible apply status reported and cleared");
  endtask

  always @(posedge clk) begin
    if (rst_ni && fault.valid && fault.code != FC_PROTO) begin
      $error("fault code %s", fault.code.name());
      errors++;
    end
  end

  initial begin
    errors = 0;
    write_data = '0;
    do_reset();
    check_reset_state();
    apply_idle();
    apply_busy();
    apply_in_flush();
    flush_in_apply();
    apply_with_flush();
    flush_in_time();
    expect_true(fault_pulses == 0, "no fault in normal sequences");
    flush_limit();
    do_reset();
    forced_end_refuses_resume();
    do_reset();
    check_reset_state();
    impossible_state();
    do_reset();
    apply_idle();
    if (errors != 0) begin
      $fatal(1, "ctrl: FAIL, %0d errors", errors);
    end
    $display("ctrl: PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "ctrl: FAIL, time-out");
  end

endmodule
