// Reset synchronizer: asserts asynchronously, releases after two clock edges.
module ckb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // The input also gates the output directly. A flop powered up with the reset already low sees no
  // falling edge and would hold its value until the first clock edge, so the flops alone cannot
  // assert the internal reset at once.
  assign rst_no = sync_q[1] && rst_ni;

endmodule
