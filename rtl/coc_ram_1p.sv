// One-port RAM wrapper. Read data is valid in the cycle after a read request.
//
// Arrays over 4,096 bits become a tiling of ASAP7 one-port macros when the
// build defines COC_USE_MACROS. We pick the macro whose tiling of Depth by
// Width has the least area (areas from the platform's liberty files, in units
// of 0.01 um2), ties going to fewer tiles. Smaller arrays stay as flops.

`include "coc_assert.svh"

module coc_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic clk_i,
  // Only the assertions use the reset; the array has none
  input  logic rst_ni,
  input  logic req_i,
  input  logic we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef COC_USE_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = Depth * Width > FlopLimitBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // One-port macros of the platform
  localparam int unsigned NumMacros = 15;
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  localparam macro_t Macros[NumMacros] = '{
      '{depth: 64, width: 21, area: 5644},  // fakeram7_64x21
      '{depth: 64, width: 25, area: 6719},  // fakeram7_64x25
      '{depth: 64, width: 28, area: 7525},  // fakeram7_64x28
      '{depth: 64, width: 256, area: 151741},  // fakeram7_64x256
      '{depth: 128, width: 64, area: 34399},  // fakeram7_128x64
      '{depth: 256, width: 32, area: 34399},  // fakeram7_256x32
      '{depth: 256, width: 34, area: 36548},  // fakeram7_256x34
      '{depth: 256, width: 256, area: 275188},  // fakeram7_256x256
      '{depth: 2048, width: 39, area: 335386},  // fakeram7_2048x39
      '{depth: 256, width: 64, area: 68797},  // fakeram_256x64
      '{depth: 256, width: 128, area: 137594},  // fakeram_256x128
      '{depth: 32, width: 46, area: 6181},  // fakeram_32x46
      '{depth: 512, width: 8, area: 17199},  // fakeram_512x8
      '{depth: 64, width: 20, area: 5375},  // fakeram_64x20
      '{depth: 64, width: 22, area: 5912}  // fakeram_64x22
  };

  function automatic int unsigned pick_macro();
    longint unsigned best_area = '1;
    int unsigned best_tiles = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = ((Depth + Macros[m].depth - 1) / Macros[m].depth) *
              ((Width + Macros[m].width - 1) / Macros[m].width);
      area = longint'(tiles) * Macros[m].area;
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best_area = area;
        best_tiles = tiles;
        best = m;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned TileDepth = Macros[Macro].depth;
    localparam int unsigned TileWidth = Macros[Macro].width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] rdata_pad;

    assign tile_addr = addr_i[TileAddrWidth-1:0];
    assign wdata_pad = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign row = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    // Row of the last read, for the output select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = rdata_pad[read_row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;
      assign enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_pad[c*TileWidth+:TileWidth];
        assign rdata_pad[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_m
            fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          1: begin : g_m
            fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          2: begin : g_m
            fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          3: begin : g_m
            fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          4: begin : g_m
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          5: begin : g_m
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          6: begin : g_m
            fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          7: begin : g_m
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          8: begin : g_m
            fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          9: begin : g_m
            fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          10: begin : g_m
            fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          11: begin : g_m
            fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          12: begin : g_m
            fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          13: begin : g_m
            fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          14: begin : g_m
            fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `COC_ASSERT_INIT(depth_a, Depth >= 2)
  `COC_ASSERT_INIT(width_a, Width >= 1)

  `COC_ASSERT(addr_range_a, req_i |-> int'(addr_i) < Depth)

endmodule
