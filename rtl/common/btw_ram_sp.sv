// Arrays of up to 4096 bits are kept in flops (g_flop.mem). Larger ones are
// tiled onto one-port macros by the first rule that fits:
//   depth a multiple of 2048             fakeram7_2048x39
//   depth a multiple of 256, width > 64  fakeram7_256x256
//   depth a multiple of 128              fakeram7_128x64
// Any other shape stops elaboration. Tile g_macro.g_row[r].g_col[c].u_macro
// holds words r*TileDepth to r*TileDepth+TileDepth-1 at macro address
// addr % TileDepth, and data bits c*TileWidth up to c*TileWidth+TileWidth-1.
// Bits past Width in the last column are written as zero and never read.
//   16384 x 55   2048x39, 8 rows by addr[13:11], columns bits 38:0 and 54:39
//   1024 x 172   256x256, 4 rows by addr[9:8], one column bits 171:0
module btw_ram_sp #(
    parameter  int Depth     = 1024,
    parameter  int Width     = 64,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  localparam bit InFlops = Depth * Width <= 4096;
  localparam int TileDepth =
      InFlops ? Depth :
      Depth % 2048 == 0 ? 2048 :
      Depth % 256 == 0 && Width > 64 ? 256 :
      Depth % 128 == 0 ? 128 : 0;
  localparam int TileWidth = InFlops ? Width : TileDepth == 2048 ? 39 : TileDepth == 256 ? 256 : 64;
  localparam int TileAddrWidth = $clog2(TileDepth);
  localparam int Rows = TileDepth == 0 ? 1 : Depth / TileDepth;
  localparam int Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int SpanWidth = Cols * TileWidth;

  logic [     Rows-1:0] row_hit;
  logic [SpanWidth-1:0] wide_wdata;
  logic [SpanWidth-1:0] row_rdata  [Rows];

  assign wide_wdata = SpanWidth'(wdata);

  for (genvar r = 0; r < Rows; r++) begin : g_hit
    assign row_hit[r] = {1'b0, addr} >> TileAddrWidth == (AddrWidth + 1)'(r);
  end

  // read data mux
  if (Rows == 1) begin : g_one_row
    assign rdata = row_rdata[0][Width-1:0];
  end else begin : g_rows
    logic [     Rows-1:0] read_row;
    logic [SpanWidth-1:0] wide_rdata;

    // A tile's rd_out holds until that tile is read again, so the row of the
    // last read selects the output.
    always_ff @(posedge clk) begin
      if (en && !write) read_row <= row_hit;
    end

    always_comb begin
      wide_rdata = '0;
      for (int r = 0; r < Rows; r++) begin
        if (read_row[r]) wide_rdata |= row_rdata[r];
      end
    end

    assign rdata = wide_rdata[Width-1:0];
  end

  // storage
  if (InFlops) begin : g_flop
    logic [Width-1:0] mem[Depth];

    // plain always so that testbenches can flip bits in mem
    always @(posedge clk) begin
      if (en && row_hit[0] && write) mem[addr] <= wide_wdata;
    end

    always_ff @(posedge clk) begin
      if (en && row_hit[0] && !write) row_rdata[0] <= mem[addr];
    end

  end else if (TileDepth == 2048) begin : g_macro
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && row_hit[r]),
            .we_in  (write),
            .addr_in(addr[TileAddrWidth-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

  end else if (TileDepth == 256) begin : g_macro
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en && row_hit[r]),
            .we_in  (write),
            .addr_in(addr[TileAddrWidth-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

  end else if (TileDepth == 128) begin : g_macro
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en && row_hit[r]),
            .we_in  (write),
            .addr_in(addr[TileAddrWidth-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

  end else begin : g_unsupported
    $error("btw_ram_sp: no macro tiling for %0d x %0d bits", Depth, Width);
  end

endmodule
