// Register map testbench for the one-port and four-port variants.
module tb_regs;

  logic clk;
  logic done_one;
  logic done_four;
  int   errors_one;
  int   errors_four;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  regs_bench #(
      .NumPorts(1)
  ) u_one (
      .clk_i(clk),
      .done_o(done_one),
      .errors_o(errors_one)
  );

  regs_bench #(
      .NumPorts(4)
  ) u_four (
      .clk_i(clk),
      .done_o(done_four),
      .errors_o(errors_four)
  );

  initial begin
    wait (done_one && done_four);
    if (errors_one + errors_four != 0) begin
      $fatal(1, "regs: FAIL, %0d errors", errors_one + errors_four);
    end
    $display("regs: PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "regs: FAIL, time-out");
  end

endmodule
