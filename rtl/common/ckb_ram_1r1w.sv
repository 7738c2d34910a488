// One-read one-write RAM wrapper, registered read data, no write mask.
module ckb_ram_1r1w #(
    parameter int unsigned Depth = 96,
    parameter int unsigned Width = 320,
    parameter bit UseMacro = 1'b1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = 7;
  localparam int unsigned NumMacros = (Width + MacroWidth - 1) / MacroWidth;

  if (UseMacro) begin : g_macro
    // ASAP7 register-file macros, 128 x 64, side by side
    logic [NumMacros*MacroWidth-1:0] wr_data_wide;
    logic [NumMacros*MacroWidth-1:0] rd_data_wide;

    assign wr_data_wide = {{(NumMacros * MacroWidth - Width) {1'b0}}, wr_data_i};
    assign rd_data_o = rd_data_wide[Width-1:0];

    for (genvar m = 0; m < NumMacros; m++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (MacroAddrW'(rd_addr_i)),
          .rdata_out(rd_data_wide[m*MacroWidth+:MacroWidth]),
          .wen_in   (wr_en_i),
          .waddr_in (MacroAddrW'(wr_addr_i)),
          .wdata_in (wr_data_wide[m*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_wr_addr_range, wr_en_i |-> (int'(wr_addr_i) < Depth))
  `CKB_ASSERT(a_rd_addr_range, rd_en_i |-> (int'(rd_addr_i) < Depth))
  `CKB_ASSERT(a_depth_fits, !UseMacro || (Depth <= MacroDepth))

endmodule
