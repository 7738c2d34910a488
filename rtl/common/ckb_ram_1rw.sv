// Single-port RAM wrapper, registered read data, whole-row write.
module ckb_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 312,
    parameter bit UseMacro = 1'b1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,       // one access: write when we_i, else read
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wr_data_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned WideW = 256;
  localparam int unsigned NarrowW = 32;
  localparam int unsigned NumWide = Width / WideW;
  localparam int unsigned WideBits = NumWide * WideW;
  localparam int unsigned NumNarrow = (Width - WideBits + NarrowW - 1) / NarrowW;
  localparam int unsigned MacroBits = WideBits + NumNarrow * NarrowW;

  if (UseMacro) begin : g_macro
    // ASAP7 single-port macros: 256 x 256 columns, then 256 x 32 columns for the rest
    logic [MacroBits-1:0] wr_data_wide;
    // verilator lint_off UNUSEDSIGNAL
    logic [MacroBits-1:0] rd_data_wide;  // columns past Width are padding
    // verilator lint_on UNUSEDSIGNAL

    assign wr_data_wide = {{(MacroBits - Width) {1'b0}}, wr_data_i};
    assign rd_data_o = rd_data_wide[Width-1:0];

    for (genvar m = 0; m < NumWide; m++) begin : g_wide
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(MacroAddrW'(addr_i)),
          .wd_in  (wr_data_wide[m*WideW+:WideW]),
          .rd_out (rd_data_wide[m*WideW+:WideW])
      );
    end

    for (genvar m = 0; m < NumNarrow; m++) begin : g_narrow
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(MacroAddrW'(addr_i)),
          .wd_in  (wr_data_wide[WideBits+m*NarrowW+:NarrowW]),
          .rd_out (rd_data_wide[WideBits+m*NarrowW+:NarrowW])
      );
    end
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
      if (en_i && !we_i) begin
        rd_data_q <= mem_q[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_addr_range, en_i |-> (int'(addr_i) < Depth))
  `CKB_ASSERT(a_depth_fits, !UseMacro || (Depth == MacroDepth))

endmodule
