// Unit testbench of the write engine in its four-port build.
`timescale 1ns / 1ps

module tb_wr4;

  // Unequal weights, so that the commit pick's port turns differ in length. A weight of 0 acts as 1.
  tb_wr #(
      .NumPorts(4),
      .Weights (16'h3021)
  ) u_bench ();

endmodule
