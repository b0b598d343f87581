// Arrays of up to 4096 bits are kept in flops (g_flop.mem). Larger ones are
// tiled onto 1R1W macros by the first rule that fits:
//   depth a multiple of 128  fakeregfile_128x64
//   depth a multiple of 64   fakeregfile_64x64
// Any other shape stops elaboration. Tile g_macro.g_row[r].g_col[c].u_macro
// holds words r*TileDepth to r*TileDepth+TileDepth-1 at macro address
// addr % TileDepth, and data bits c*64 up to c*64+63. Bits past Width in the
// last column are written as zero and never read.
//   1024 x 120   128x64, 8 rows by addr[9:7], columns bits 63:0 and 119:64
//   1024 x 80    128x64, 8 rows by addr[9:7], columns bits 63:0 and 79:64
//   1024 x 16    128x64, 8 rows by addr[9:7], one column bits 15:0
//   64 x 144     64x64, one row, columns bits 63:0, 127:64 and 143:128
// A read of the address written in the same cycle returns the old word.
module btw_ram_1r1w #(
    parameter  int Depth     = 1024,
    parameter  int Width     = 64,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data
);

  localparam bit InFlops = Depth * Width <= 4096;
  localparam int TileDepth = InFlops ? Depth : Depth % 128 == 0 ? 128 : Depth % 64 == 0 ? 64 : 0;
  localparam int TileWidth = InFlops ? Width : 64;
  localparam int TileAddrWidth = $clog2(TileDepth);
  localparam int Rows = TileDepth == 0 ? 1 : Depth / TileDepth;
  localparam int Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int SpanWidth = Cols * TileWidth;

  logic [     Rows-1:0] rd_hit;
  logic [     Rows-1:0] wr_hit;
  logic [SpanWidth-1:0] wide_wdata;
  logic [SpanWidth-1:0] row_rdata  [Rows];

  assign wide_wdata = SpanWidth'(wr_data);

  for (genvar r = 0; r < Rows; r++) begin : g_hit
    assign rd_hit[r] = {1'b0, rd_addr} >> TileAddrWidth == (AddrWidth + 1)'(r);
    assign wr_hit[r] = {1'b0, wr_addr} >> TileAddrWidth == (AddrWidth + 1)'(r);
  end

  // read data mux
  if (Rows == 1) begin : g_one_row
    assign rd_data = row_rdata[0][Width-1:0];
  end else begin : g_rows
    logic [     Rows-1:0] read_row;
    logic [SpanWidth-1:0] wide_rdata;

    // A tile's rdata_out holds until that tile is read again, so the row of
    // the last read selects the output.
    always_ff @(posedge clk) begin
      if (rd_en) read_row <= rd_hit;
    end

    always_comb begin
      wide_rdata = '0;
      for (int r = 0; r < Rows; r++) begin
        if (read_row[r]) wide_rdata |= row_rdata[r];
      end
    end

    assign rd_data = wide_rdata[Width-1:0];
  end

  // storage
  if (InFlops) begin : g_flop
    logic [Width-1:0] mem[Depth];

    // plain always so that testbenches can flip bits in mem
    always @(posedge clk) begin
      if (wr_en && wr_hit[0]) mem[wr_addr] <= wide_wdata;
    end

    always_ff @(posedge clk) begin
      if (rd_en && rd_hit[0]) row_rdata[0] <= mem[rd_addr];
    end

  end else if (TileDepth == 128) begin : g_macro
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && rd_hit[r]),
            .raddr_in (rd_addr[TileAddrWidth-1:0]),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (wr_en && wr_hit[r]),
            .waddr_in (wr_addr[TileAddrWidth-1:0]),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ('1)
        );
      end
    end

  end else if (TileDepth == 64) begin : g_macro
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && rd_hit[r]),
            .raddr_in (rd_addr[TileAddrWidth-1:0]),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (wr_en && wr_hit[r]),
            .waddr_in (wr_addr[TileAddrWidth-1:0]),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ('1)
        );
      end
    end

  end else begin : g_unsupported
    $error("btw_ram_1r1w: no macro tiling for %0d x %0d bits", Depth, Width);
  end

endmodule
