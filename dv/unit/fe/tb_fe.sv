// Front-end unit testbench: the one-port and the four-port variant side by side.
module tb_fe;

  logic done_wide, done_narrow;
  int errors_wide, errors_narrow;

  fe_bench #(
      .DataW  (256),
      .IdW    (6),
      .PortIdx(0)
  ) u_wide (
      .done_o  (done_wide),
      .errors_o(errors_wide)
  );

  fe_bench #(
      .DataW  (128),
      .IdW    (4),
      .PortIdx(2)
  ) u_narrow (
      .done_o  (done_narrow),
      .errors_o(errors_narrow)
  );

  initial begin
    wait (done_wide && done_narrow);
    if (errors_wide + errors_narrow == 0) begin
      $display("PASS tb_fe");
    end else begin
      $error("FAIL tb_fe: %0d errors on the 256-bit port, %0d on the 128-bit port", errors_wide,
             errors_narrow);
    end
    $finish;
  end

  initial begin
    #5000000;
    $error("FAIL tb_fe: time-out");
    $finish;
  end

endmodule
