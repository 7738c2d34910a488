// Register map checks for one variant, with the controller behind the registers.
module regs_bench
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  // EXPECTED MAP
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_RW1C
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;     // bits that hold a written value
    logic [31:0]     pattern;  // value written in the access test
  } entry_t;

  localparam logic [31:0] QosResetOne = 32'h4060_C301;  // 1, 48, 48, 96, 64
  localparam logic [31:0] QosResetFour = 32'h1018_30C1;  // 1, 12, 12, 24, 16

  entry_t map[$];

  function automatic void add(string name, logic [11:0] offset, access_e access, logic [31:0] reset,
                              logic [31:0] mask, logic [31:0] pattern = 32'hFFFF_FFFF);
    entry_t e;
    e.name = name;
    e.offset = offset;
    e.access = access;
    e.reset = reset;
    e.mask = mask;
    e.pattern = pattern;
    map.push_back(e);
  endfunction

  function automatic void build_map();
    logic [31:0] qos_reset;
    qos_reset = (NumPorts == 1) ? QosResetOne : QosResetFour;
    add("ID", 12'h000, ACC_RO, {16'hCB10, 8'(NumPorts), 8'h10}, '0);
    add("STATE", 12'h004, ACC_RO, 32'h0, '0);
    add("CMD", 12'h008, ACC_WO, 32'h0, '0);
    add("RETRY_MAX", 12'h00C, ACC_RW, 32'd4, 32'h0000_000F);
    add("FLUSH_LIMIT", 12'h010, ACC_RW, 32'd1024, 32'h0000_FFFF);
    add("TIMEOUT", 12'h014, ACC_RW, 32'd64, 32'h0000_00FF);
    add("TICK_DIV", 12'h018, ACC_RW, 32'd256, 32'h0000_FFFF);
    add("FAULT_STATUS", 12'h020, ACC_RW1C, 32'h0, '0);
    add("FAULT_PROMOTE", 12'h024, ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add("FAULT_IRQ_EN", 12'h028, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    add("FAULT_FIRST", 12'h02C, ACC_RO, 32'h0, '0);
    add("INJ_CTRL", 12'h030, ACC_RW, 32'h0, 32'h0001_FF0F, 32'h7FFF_FFFF);
    add("DOM_FAILED_LO", 12'h040, ACC_RW1C, 32'h0, '0);
    add("DOM_FAILED_HI", 12'h044, ACC_RW1C, 32'h0, '0);
    for (int p = 0; p < NumPorts; p++) begin
      for (int active = 0; active < 2; active++) begin
        logic [11:0] base;
        access_e access;
        string prefix;
        base   = 12'((active ? 12'h200 : 12'h100) + 12'h40 * p);
        access = active ? ACC_RO : ACC_RW;
        prefix = $sformatf("%s%0d_", active ? "ACTIVE" : "SHADOW", p);
        add({prefix, "DMODE"}, base + 12'h00, access, 32'h0, active ? '0 : 32'h3, 32'hFFFF_FFFE);
        add({prefix, "QOS"}, base + 12'h04, access, qos_reset, active ? '0 : 32'h7F7F_FFFF);
        for (int w = 0; w < 4; w++) begin
          add($sformatf("%sWIN%0d_BASE", prefix, w), base + 12'(12'h10 + 12'h0C * w), access, 32'h0,
              active ? '0 : 32'h0FFF_FFFF);
          add($sformatf("%sWIN%0d_TARGET", prefix, w), base + 12'(12'h14 + 12'h0C * w), access,
              32'h0, active ? '0 : 32'h0FFF_FFFF);
          add($sformatf("%sWIN%0d_CFG", prefix, w), base + 12'(12'h18 + 12'h0C * w), access,
              (w == 0) ? 32'h0000_2801 : 32'h0, active ? '0 : 32'h0000_3F01);
        end
      end
    end
  endfunction

  // DUT
  logic rst_ni;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  ckb_port_cfg_t [NumPorts-1:0] shadow_cfg;
  logic [NumPorts-1:0] shadow_written;
  logic [NumPorts-1:0] shadow_taken;
  ckb_port_cfg_t [NumPorts-1:0] active_cfg;
  ckb_glb_cfg_t glb_cfg;
  logic apply;
  logic flush;
  logic resume;
  logic [NumDom-1:0] dom_fail_clr;
  ckb_state_e state;
  ckb_apply_e apply_status;
  logic link_up;
  logic forced_end;
  logic [NumDom-1:0] dom_failed;
  logic [NumFaultCodes-1:0] fault_clr;
  logic [NumFaultCodes-1:0] fault_promote;
  logic [NumFaultCodes-1:0] fault_irq_en;
  logic inj_arm;
  ckb_inj_point_e inj_point;
  logic [8:0] inj_bit;
  logic [NumFaultCodes-1:0] fault_status;
  ckb_fault_t fault_first;
  logic inj_armed;

  logic [NumPorts-1:0] accept_en;
  logic safe;
  logic flush_active;
  logic flush_force;
  logic link_en;
  ckb_fault_t ctrl_fault;

  ckb_regs #(
      .NumPorts(NumPorts)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b000),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .shadow_cfg_o(shadow_cfg),
      .shadow_written_o(shadow_written),
      .shadow_taken_i(shadow_taken),
      .active_cfg_i(active_cfg),
      .glb_cfg_o(glb_cfg),
      .apply_o(apply),
      .flush_o(flush),
      .resume_o(resume),
      .dom_fail_clr_o(dom_fail_clr),
      .state_i(state),
      .apply_status_i(apply_status),
      .link_up_i(link_up),
      .forced_end_i(forced_end),
      .dom_failed_i(dom_failed),
      .fault_clr_o(fault_clr),
      .fault_promote_o(fault_promote),
      .fault_irq_en_o(fault_irq_en),
      .inj_arm_o(inj_arm),
      .inj_point_o(inj_point),
      .inj_bit_o(inj_bit),
      .fault_status_i(fault_status),
      .fault_first_i(fault_first),
      .inj_armed_i(inj_armed)
  );

  ckb_ctrl #(
      .NumPorts(NumPorts)
  ) u_ctrl (
      .clk_i(clk_i),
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
      .fe_idle_i('1),
      .wr_port_idle_i('1),
      .rd_port_idle_i('1),
      .wr_flush_done_i(1'b1),
      .rd_flush_done_i(1'b1),
      .link_en_o(link_en),
      .link_up_i(link_up),
      .fatal_i(1'b0),
      .forced_end_i(forced_end),
      .fault_o(ctrl_fault)
  );

  // PULSE MONITOR
  int apply_pulses;
  int flush_pulses;
  int resume_pulses;
  int inj_arm_pulses;
  int fault_clr_pulses;
  int dom_clr_pulses;
  logic [31:0] fault_clr_seen;
  logic [31:0] fault_clr_in_access;
  logic [NumDom-1:0] dom_clr_seen;
  ckb_inj_point_e inj_point_seen;
  logic [8:0] inj_bit_seen;

  always @(posedge clk_i) begin
    if (apply) apply_pulses++;
    if (flush) flush_pulses++;
    if (resume) resume_pulses++;
    if (inj_arm) begin
      inj_arm_pulses++;
      inj_point_seen = inj_point;
      inj_bit_seen   = inj_bit;
    end
    if (fault_clr != '0) begin
      fault_clr_pulses++;
      fault_clr_seen = fault_clr;
    end
    // A write takes effect at the edge that ends its access phase
    if (psel && penable && pready && pwrite && (paddr == 12'h020)) begin
      fault_clr_in_access = fault_clr;
    end
    if (dom_fail_clr != '0) begin
      dom_clr_pulses++;
      dom_clr_seen = dom_fail_clr;
    end
  end

  function automatic void clear_pulses();
    apply_pulses = 0;
    flush_pulses = 0;
    resume_pulses = 0;
    inj_arm_pulses = 0;
    fault_clr_pulses = 0;
    dom_clr_pulses = 0;
    fault_clr_seen = '0;
    fault_clr_in_access = '0;
    dom_clr_seen = '0;
  endfunction

  // The safety unit registers the arm one cycle after the pulse
  always @(posedge clk_i) begin
    if (rst_ni && inj_arm) inj_armed <= 1'b1;
  end

  // APB DRIVER
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk_i);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) begin
      $error("%0d ports: no zero-wait access at 0x%03h", NumPorts, addr);
      errors_o++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk_i);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    if (err !== expect_err) begin
      $error("%0d ports: write 0x%03h pslverr %b, expected %b", NumPorts, addr, err, expect_err);
      errors_o++;
    end
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected,
                            input logic expect_err = 1'b0, input string what = "");
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== expect_err) begin
      $error("%0d ports: read 0x%03h %s pslverr %b, expected %b", NumPorts, addr, what, err,
             expect_err);
      errors_o++;
    end else if (!expect_err && (rdata !== expected)) begin
      $error("%0d ports: read 0x%03h %s = 0x%08h, expected 0x%08h", NumPorts, addr, what, rdata,
             expected);
      errors_o++;
    end
  endtask

  task automatic expect_true(input logic condition, input string what);
    if (condition !== 1'b1) begin
      $error("%0d ports: %s", NumPorts, what);
      errors_o++;
    end
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] new_word,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return result;
  endfunction

  // SEQUENCES
  task automatic check_resets();
    foreach (map[i]) begin
      check_read(map[i].offset, map[i].reset, 1'b0, {map[i].name, " reset"});
    end
  endtask

  task automatic check_access();
    foreach (map[i]) begin
      entry_t e;
      logic [31:0] partial;
      e = map[i];
      unique case (e.access)
        ACC_RW: begin
          write_reg(e.offset, e.pattern);
          check_read(e.offset, e.pattern & e.mask, 1'b0, {e.name, " ones"});
          write_reg(e.offset, 32'h0);
          check_read(e.offset, 32'h0, 1'b0, {e.name, " zeros"});
          partial = merge(32'h0, e.pattern, 4'b0101);
          write_reg(e.offset, e.pattern, 4'b0101);
          check_read(e.offset, partial & e.mask, 1'b0, {e.name, " strobes 0101"});
          write_reg(e.offset, 32'h0, 4'b0000);
          check_read(e.offset, partial & e.mask, 1'b0, {e.name, " no strobes"});
          write_reg(e.offset, e.reset);
          check_read(e.offset, e.reset, 1'b0, {e.name, " restored"});
        end
        ACC_RO: begin
          write_reg(e.offset, ~e.reset, 4'hF, 1'b1);
          check_read(e.offset, e.reset, 1'b0, {e.name, " after refused write"});
        end
        ACC_WO: begin
          check_read(e.offset, 32'h0, 1'b0, {e.name, " reads zero"});
        end
        ACC_RW1C: begin
          write_reg(e.offset, 32'h0);
          check_read(e.offset, e.reset, 1'b0, {e.name, " after zero write"});
        end
        default: begin
        end
      endcase
    end
    if (shadow_written != '1) begin
      $error("%0d ports: written flags 0b%b after shadow writes", NumPorts, shadow_written);
      errors_o++;
    end
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[$];
    holes = '{
        12'h001,
        12'h002,
        12'h01C,
        12'h034,
        12'h038,
        12'h03C,
        12'h048,
        12'h0FC,
        12'h108,
        12'h10C,
        12'h208,
        12'h20C,
        12'h300,
        12'h400,
        12'hFFC
    };
    for (int p = NumPorts; p < 4; p++) begin
      holes.push_back(12'(12'h100 + 12'h40 * p));
      holes.push_back(12'(12'h204 + 12'h40 * p));
    end
    foreach (holes[i]) begin
      check_read(holes[i], 32'h0, 1'b1, "unmapped");
      write_reg(holes[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
  endtask

  task automatic check_status();
    // STATE fields
    link_up   = 1'b1;
    inj_armed = 1'b1;
    check_read(12'h004, 32'h0000_0084, 1'b0, "STATE link up, armed");
    inj_armed = 1'b0;

    // Fault log
    fault_status = 32'hA5A5_0F0F;
    fault_first = '{valid: 1'b1, code: FC_PROTO, index: 8'h5A};
    check_read(12'h020, 32'hA5A5_0F0F, 1'b0, "FAULT_STATUS");
    check_read(12'h02C, 32'h8000_5A17, 1'b0, "FAULT_FIRST");
    clear_pulses();
    write_reg(12'h020, 32'hFFFF_0F01, 4'b0011);
    repeat (2) @(posedge clk_i);
    expect_true(fault_clr_pulses == 1, "FAULT_STATUS write gives one clear pulse");
    expect_true(fault_clr_seen == 32'h0000_0F01, "FAULT_STATUS clear honours strobes");
    expect_true(fault_clr_in_access == 32'h0000_0F01,
                "FAULT_STATUS clear reaches the safety unit at the end of its access phase");
    fault_status = '0;
    fault_first  = '0;

    // Failed domains
    dom_failed   = 64'h8000_0001_0000_0002;
    check_read(12'h040, 32'h0000_0002, 1'b0, "DOM_FAILED_LO");
    check_read(12'h044, 32'h8000_0001, 1'b0, "DOM_FAILED_HI");
    clear_pulses();
    write_reg(12'h044, 32'h8000_0000);
    repeat (2) @(posedge clk_i);
    expect_true(dom_clr_pulses == 1, "DOM_FAILED_HI write gives one clear pulse");
    expect_true(dom_clr_seen == 64'h8000_0000_0000_0000, "DOM_FAILED_HI clears bit 63");
    clear_pulses();
    write_reg(12'h040, 32'h0000_0002);
    repeat (2) @(posedge clk_i);
    expect_true(dom_clr_seen == 64'h0000_0000_0000_0002, "DOM_FAILED_LO clears bit 1");
    dom_failed = '0;

    // Injection arm, seen by a read right after the write
    clear_pulses();
    write_reg(12'h030, 32'h8000_0A05);
    check_read(12'h004, 32'h0000_0084, 1'b0, "STATE right after the arm");
    repeat (2) @(posedge clk_i);
    expect_true(inj_arm_pulses == 1, "INJ_CTRL bit 31 gives one arm pulse");
    expect_true((inj_point_seen == INJ_DATI) && (inj_bit_seen == 9'd10),
                "injection point and bit held with the arm pulse");
    check_read(12'h030, 32'h8000_0A05, 1'b0, "INJ_CTRL while armed");
    inj_armed = 1'b0;
    clear_pulses();
    write_reg(12'h030, 32'h8000_0000, 4'b0111);
    repeat (2) @(posedge clk_i);
    expect_true(inj_arm_pulses == 0, "INJ_CTRL arm needs strobe 3");
    write_reg(12'h030, 32'h0);
  endtask

  task automatic wait_state(input ckb_state_e target);
    int cycles;
    cycles = 0;
    while ((state != target) && (cycles < 100)) begin
      @(posedge clk_i);
      cycles++;
    end
    expect_true(state == target, $sformatf("state reaches %s", target.name()));
  endtask

  // Random accesses against a model of the map, then one transfer of every port
  task automatic check_random(input int count);
    logic [31:0] model[int];
    foreach (map[i]) model[i] = (map[i].offset == 12'h004) ? 32'h0000_0004 : map[i].reset;
    for (int n = 0; n < count; n++) begin
      int i;
      entry_t e;
      logic [31:0] data;
      logic [3:0] strb;
      i = $urandom_range(map.size() - 1);
      e = map[i];
      data = $urandom();
      strb = 4'($urandom());
      if (e.access == ACC_WO) continue;
      if (e.offset == 12'h030) data[31] = 1'b0;
      if ($urandom_range(1) == 0) begin
        check_read(e.offset, model[i], 1'b0, {e.name, " random read"});
      end else if (e.access == ACC_RW) begin
        logic [31:0] merged;
        write_reg(e.offset, data, strb);
        merged = merge(model[i], data, strb) & e.mask;
        if (e.mask == 32'h3 && merged[1:0] == 2'd3) merged = model[i];
        model[i] = merged;
      end else begin
        write_reg(e.offset, data, strb, e.access == ACC_RO);
      end
    end

    // Apply copies every shadow block to its active block
    write_reg(12'h008, 32'h1);
    repeat (20) @(posedge clk_i);
    foreach (map[i]) begin
      if (map[i].offset >= 12'h100 && map[i].offset < 12'h200) begin
        check_read(map[i].offset + 12'h100, model[i], 1'b0, {map[i].name, " after apply"});
      end
    end

    // Back to reset values
    foreach (map[i]) begin
      if (map[i].access == ACC_RW) write_reg(map[i].offset, map[i].reset);
    end
    write_reg(12'h008, 32'h1);
    repeat (20) @(posedge clk_i);
  endtask

  task automatic check_commands();
    logic [11:0] shadow_qos;
    logic [11:0] active_qos;
    shadow_qos = 12'(12'h104 + 12'h40 * (NumPorts - 1));
    active_qos = 12'(12'h204 + 12'h40 * (NumPorts - 1));

    // Apply through CMD
    write_reg(shadow_qos, 32'h0102_0304);
    expect_true(shadow_written[NumPorts-1] == 1'b1, "shadow write sets its port's flag");
    check_read(active_qos, (NumPorts == 1) ? QosResetOne : QosResetFour, 1'b0,
               "active QOS before apply");
    clear_pulses();
    write_reg(12'h008, 32'h1);
    check_read(12'h004, 32'h0000_0014, 1'b0, "STATE busy right after the apply");
    repeat (20) @(posedge clk_i);
    expect_true(apply_pulses == 1, "CMD apply gives one pulse");
    expect_true(flush_pulses == 0 && resume_pulses == 0, "CMD apply gives no other pulse");
    check_read(active_qos, 32'h0102_0304, 1'b0, "active QOS after apply");
    expect_true(shadow_written == '0, "written flags cleared by the transfer");
    check_read(12'h004, 32'h0000_0024, 1'b0, "STATE after apply");

    // Flush, safe state and resume through CMD
    clear_pulses();
    write_reg(12'h008, 32'h2);
    wait_state(STATE_SAFE);
    expect_true(flush_pulses == 1, "CMD flush gives one pulse");
    check_read(12'h004, 32'h0000_0026, 1'b0, "STATE in safe state");
    write_reg(12'h008, 32'h1);
    repeat (2) @(posedge clk_i);
    check_read(12'h004, 32'h0000_0036, 1'b0, "STATE after a rejected apply");
    clear_pulses();
    write_reg(12'h008, 32'h4);
    wait_state(STATE_RUN);
    expect_true(resume_pulses == 1, "CMD resume gives one pulse");
    write_reg(12'h008, 32'h7, 4'b1110);
    repeat (4) @(posedge clk_i);
    expect_true(apply_pulses + flush_pulses == 0, "CMD needs strobe 0");
    write_reg(shadow_qos, (NumPorts == 1) ? QosResetOne : QosResetFour);
    write_reg(12'h008, 32'h1);
    repeat (20) @(posedge clk_i);
  endtask

  initial begin
    rst_ni = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    link_up = 1'b0;
    forced_end = 1'b0;
    dom_failed = '0;
    fault_status = '0;
    fault_first = '0;
    inj_armed = 1'b0;
    errors_o = 0;
    done_o = 1'b0;
    clear_pulses();
    build_map();

    // Access in the first cycle after reset
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    check_read(12'h000, {16'hCB10, 8'(NumPorts), 8'h10}, 1'b0, "ID first access");
    check_resets();
    check_access();
    check_unmapped();
    check_status();
    check_random(600);
    check_commands();

    // A forced end is shown and blocks resume until reset
    forced_end = 1'b1;
    check_read(12'h004, 32'h0000_002C, 1'b0, "STATE forced end");
    write_reg(12'h008, 32'h2);
    wait_state(STATE_SAFE);
    write_reg(12'h008, 32'h4);
    repeat (10) @(posedge clk_i);
    expect_true(state == STATE_SAFE, "resume refused after a forced end");

    // Reset in the middle of a write, then every reset value again
    write_reg(12'h024, 32'h1234_5678);
    write_reg(12'h100, 32'h2);
    @(negedge clk_i);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h010;
    pwdata = 32'h0000_0010;
    pstrb  = 4'hF;
    #2 rst_ni = 1'b0;
    @(negedge clk_i);
    penable = 1'b1;
    #1;
    expect_true(pready == 1'b0, "pready low in reset");
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
    forced_end = 1'b0;
    link_up = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;
    check_resets();
    expect_true(shadow_written == '0 && state == STATE_RUN, "written flags and state reset");
    $display("%0d ports: %0d registers, %0d errors", NumPorts, map.size(), errors_o);
    done_o = 1'b1;
  end

endmodule
