module btw_ram_1r1w_shape_tb #(
    parameter int Depth = 1024,
    parameter int Width = 64,
    parameter bit InFlops = 1'b0,
    parameter int TileDepth = Depth,
    parameter int TileWidth = Width,
    parameter int Rows = 1,
    parameter int Cols = 1,
    parameter int Cycles = 20000
) (
    input  logic clk,
    output bit   done,
    output int   passed,
    output int   failed
);

  localparam int AddrWidth = $clog2(Depth);
  localparam int PoolSize = Depth < 64 ? Depth : 64;

  logic rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wr_data;

  btw_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [Width-1:0] model[int];
  int pool[PoolSize];
  logic [Width-1:0] expected;
  bit expected_known;
  int known_reads;
  int collisions;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    logic [31:0] chunk;
    for (int i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic void tally(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("MISMATCH 1r1w %0d x %0d: %s", Depth, Width, what);
    end
  endfunction

  // one cycle: check the read port, then drive the next read and write
  task automatic cycle(input bit read, input int read_address, input bit write,
                       input int write_address, input logic [Width-1:0] word);
    @(negedge clk);
    if (expected_known) begin
      tally(rd_data === expected, $sformatf("rd_data %h, expected %h", rd_data, expected));
    end
    rd_en   = read;
    rd_addr = AddrWidth'(read_address);
    wr_en   = write;
    wr_addr = AddrWidth'(write_address);
    wr_data = word;

    // the read sees the word from before this cycle's write
    if (read) begin
      expected_known = model.exists(read_address);
      if (expected_known) begin
        expected = model[read_address];
        known_reads++;
        if (write && write_address == read_address) collisions++;
      end
    end
    if (write) model[write_address] = word;
  endtask

  function automatic int random_address();
    if ($urandom_range(4) == 0) return $urandom_range(Depth - 1);
    return pool[$urandom_range(PoolSize-1)];
  endfunction

  task automatic random_traffic();
    for (int n = 0; n < Cycles; n++) begin
      int read_address = random_address();
      int write_address = $urandom_range(3) == 0 ? read_address : random_address();
      cycle($urandom_range(2) != 0, read_address, $urandom_range(1) != 0, write_address,
            random_word());
    end
  endtask

  // flip one stored bit behind the wrapper's back and expect to read it flipped
  int   flip_row;
  int   flip_col;
  int   flip_word;
  int   flip_bit;
  event flip_now;

  // a flop array counts as one tile
  if (InFlops) begin : g_flip
    initial begin
      tally($size(dut.g_flop.mem) == Depth && $bits(dut.g_flop.mem[0]) == Width, $sformatf(
            "flop array is not %0d x %0d", Depth, Width));
    end

    always @(flip_now) begin
      if (flip_row == 0 && flip_col == 0) dut.g_flop.mem[flip_word][flip_bit] ^= 1'b1;
    end
  end else begin : g_flip
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        initial begin
          tally($size(dut.g_macro.g_row[r].g_col[c].u_macro.mem) == TileDepth && $bits(
                dut.g_macro.g_row[r].g_col[c].u_macro.mem[0]) == TileWidth, $sformatf(
                "tile %0d,%0d is not %0d x %0d", r, c, TileDepth, TileWidth));
        end

        always @(flip_now) begin
          if (flip_row == r && flip_col == c) begin
            dut.g_macro.g_row[r].g_col[c].u_macro.mem[flip_word][flip_bit] ^= 1'b1;
          end
        end
      end
    end
  end

  task automatic flip_check(input int row, input int col);
    int address;
    int data_bit;
    int used_bits = Width - col * TileWidth < TileWidth ? Width - col * TileWidth : TileWidth;
    logic [Width-1:0] word = random_word();
    flip_word = $urandom_range(TileDepth - 1);
    flip_bit  = $urandom_range(used_bits - 1);
    address   = row * TileDepth + flip_word;
    data_bit  = col * TileWidth + flip_bit;
    flip_row  = row;
    flip_col  = col;
    cycle(1'b0, 0, 1'b1, address, word);
    cycle(1'b0, 0, 1'b0, 0, '0);
    ->flip_now;
    word ^= Width'(1) << data_bit;
    model[address] = word;
    cycle(1'b1, address, 1'b0, 0, '0);
    cycle(1'b0, 0, 1'b0, 0, '0);
  endtask

  initial begin
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;

    // pool: both ends of every tile row, then random addresses
    for (int i = 0; i < PoolSize; i++) pool[i] = PoolSize == Depth ? i : $urandom_range(Depth - 1);
    for (int r = 0; r < Rows && 2 * r + 1 < PoolSize && !InFlops; r++) begin
      pool[2*r]   = r * TileDepth;
      pool[2*r+1] = r * TileDepth + TileDepth - 1;
    end
    pool[PoolSize-1] = Depth - 1;

    foreach (pool[i]) cycle(1'b0, 0, 1'b1, pool[i], random_word());
    random_traffic();

    repeat (InFlops ? 8 : 1) begin
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) flip_check(r, c);
      end
    end
    random_traffic();

    tally(known_reads > Cycles / 4, $sformatf("only %0d reads of written words", known_reads));
    tally(collisions > Cycles / 100, $sformatf("only %0d same-address read and write", collisions));
    done = 1'b1;
  end

endmodule
