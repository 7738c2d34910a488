// Unit testbench of the read engine: the one-port and four-port variants side by side.
module tb_rd;

  logic        done_one;
  logic        done_four;
  int unsigned errors_one;
  int unsigned errors_four;

  tb_rd_env #(
      .NumPorts(1)
  ) u_one (
      .done_o  (done_one),
      .errors_o(errors_one)
  );

  tb_rd_env #(
      .NumPorts(4)
  ) u_four (
      .done_o  (done_four),
      .errors_o(errors_four)
  );

  initial begin
    wait (done_one === 1'b1 && done_four === 1'b1);
    if (errors_one + errors_four == 0) begin
      $display("tb_rd: PASS");
    end else begin
      $display("tb_rd: FAIL (%0d errors)", errors_one + errors_four);
    end
    $finish;
  end

endmodule
