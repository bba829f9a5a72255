// Simulation models of the ASAP7 fakeram and fakeregfile macros

// A read registers the word in the cycle after ce_in, and a write leaves the
// output as it was, which is what the flop form of the RAM wrappers does.
`define COC_GL_RAM_1P(name, depth, width) \
module name ( \
  input clk, \
  input ce_in, \
  input we_in, \
  input [$clog2(depth)-1:0] addr_in, \
  input [width-1:0] wd_in, \
  output reg [width-1:0] rd_out \
); \
  reg [width-1:0] mem [0:depth-1]; \
  always @(posedge clk) begin \
    if (ce_in) begin \
      if (we_in) mem[addr_in] <= wd_in; \
      else rd_out <= mem[addr_in]; \
    end \
  end \
endmodule

// Both clocks run together in the design. A read of the word written at the
// same edge returns the old data, because the read samples the array first.
`define COC_GL_RAM_1R1W(name, depth, width) \
module name ( \
  input rclk, \
  input ren_in, \
  input [$clog2(depth)-1:0] raddr_in, \
  output reg [width-1:0] rdata_out, \
  input wclk, \
  input wen_in, \
  input [$clog2(depth)-1:0] waddr_in, \
  input [width-1:0] wdata_in, \
  input [width-1:0] wmask_in \
); \
  reg [width-1:0] mem [0:depth-1]; \
  always @(posedge rclk) begin \
    if (ren_in) rdata_out <= mem[raddr_in]; \
  end \
  always @(posedge wclk) begin \
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in); \
  end \
endmodule

`COC_GL_RAM_1P(fakeram7_64x21, 64, 21)
`COC_GL_RAM_1P(fakeram7_64x25, 64, 25)
`COC_GL_RAM_1P(fakeram7_64x28, 64, 28)
`COC_GL_RAM_1P(fakeram7_64x256, 64, 256)
`COC_GL_RAM_1P(fakeram7_128x64, 128, 64)
`COC_GL_RAM_1P(fakeram7_256x32, 256, 32)
`COC_GL_RAM_1P(fakeram7_256x34, 256, 34)
`COC_GL_RAM_1P(fakeram7_256x256, 256, 256)
`COC_GL_RAM_1P(fakeram7_2048x39, 2048, 39)
`COC_GL_RAM_1P(fakeram_256x64, 256, 64)
`COC_GL_RAM_1P(fakeram_256x128, 256, 128)
`COC_GL_RAM_1P(fakeram_32x46, 32, 46)
`COC_GL_RAM_1P(fakeram_512x8, 512, 8)
`COC_GL_RAM_1P(fakeram_64x20, 64, 20)
`COC_GL_RAM_1P(fakeram_64x22, 64, 22)

`COC_GL_RAM_1R1W(fakeregfile_32x46, 32, 46)
`COC_GL_RAM_1R1W(fakeregfile_64x64, 64, 64)
`COC_GL_RAM_1R1W(fakeregfile_128x64, 128, 64)
