// One-read one-write RAM wrapper. A read and a write of one address in the
// same cycle return the old data.
//
// Arrays over 4,096 bits become a tiling of ASAP7 register-file macros when the
// build defines COC_USE_MACROS, picked by least area as in coc_ram_1p. Both
// macro clocks run on clk_i, and we rely on the macro reading the array before
// the write of the same edge lands, which gives the old data on a collision.

`include "coc_assert.svh"

module coc_ram_1r1w #(
  parameter int unsigned Depth = 160,
  parameter int unsigned Width = 111,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic clk_i,
  // Only the assertions use the reset; the array has none
  input  logic rst_ni,
  input  logic re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0] rdata_o,
  input  logic we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i
);

`ifdef COC_USE_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = Depth * Width > FlopLimitBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Register-file macros of the platform
  localparam int unsigned NumMacros = 3;
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  localparam macro_t Macros[NumMacros] = '{
      '{depth: 32, width: 46, area: 8241},  // fakeregfile_32x46
      '{depth: 64, width: 64, area: 22932},  // fakeregfile_64x64
      '{depth: 128, width: 64, area: 27519}  // fakeregfile_128x64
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

    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] rdata_pad;

    assign tile_raddr = raddr_i[TileAddrWidth-1:0];
    assign tile_waddr = waddr_i[TileAddrWidth-1:0];
    assign wdata_pad  = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign read_row  = RowWidth'(raddr_i >> TileAddrWidth);
      assign write_row = RowWidth'(waddr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Row of the last read, for the output select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = rdata_pad[read_row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic read_enable;
      logic write_enable;
      assign read_enable  = re_i && (read_row == RowWidth'(r));
      assign write_enable = we_i && (write_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_pad[c*TileWidth+:TileWidth];
        assign rdata_pad[r][c*TileWidth+:TileWidth] = tile_rdata;

        // No write mask in use, every write covers the whole word
        case (Macro)
          0: begin : g_m
            fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
            );
          end
          1: begin : g_m
            fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
            );
          end
          2: begin : g_m
            fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `COC_ASSERT_INIT(depth_a, Depth >= 2)
  `COC_ASSERT_INIT(width_a, Width >= 1)

  `COC_ASSERT(raddr_range_a, re_i |-> int'(raddr_i) < Depth)
  `COC_ASSERT(waddr_range_a, we_i |-> int'(waddr_i) < Depth)

endmodule
