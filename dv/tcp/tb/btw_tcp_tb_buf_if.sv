`define BTW_TCP_TB_BUF(r, c) tcp_tb.u_tcp.u_sndbuf.u_ram.g_macro.g_row[r].g_col[c].u_macro.mem

// send buffer words, 4096 x 137 on 2 rows of 4 fakeram7_2048x39 tiles
interface btw_tcp_tb_buf_if;
  localparam int TileDepth = 2048;
  localparam int TileWidth = 39;
  localparam int CodeBits = 137;

`ifdef BTW_TCP_TB_NO_SNDBUF
  function automatic bit reachable();
    return 1'b0;
  endfunction

  function automatic void flip(int word, int code_bit);
  endfunction

  function automatic logic [CodeBits-1:0] word_value(int word);
    return 'x;
  endfunction
`else
  function automatic bit reachable();
    return 1'b1;
  endfunction

  function automatic logic [TileWidth-1:0] tile(int row, int column, int address);
    case (4 * row + column)
      0: return `BTW_TCP_TB_BUF(0, 0) [address];
      1: return `BTW_TCP_TB_BUF(0, 1) [address];
      2: return `BTW_TCP_TB_BUF(0, 2) [address];
      3: return `BTW_TCP_TB_BUF(0, 3) [address];
      4: return `BTW_TCP_TB_BUF(1, 0) [address];
      5: return `BTW_TCP_TB_BUF(1, 1) [address];
      6: return `BTW_TCP_TB_BUF(1, 2) [address];
      default: return `BTW_TCP_TB_BUF(1, 3) [address];
    endcase
  endfunction

  function automatic void tile_write(int row, int column, int address,
                                     logic [TileWidth-1:0] value);
    case (4 * row + column)
      0: `BTW_TCP_TB_BUF(0, 0) [address] = value;
      1: `BTW_TCP_TB_BUF(0, 1) [address] = value;
      2: `BTW_TCP_TB_BUF(0, 2) [address] = value;
      3: `BTW_TCP_TB_BUF(0, 3) [address] = value;
      4: `BTW_TCP_TB_BUF(1, 0) [address] = value;
      5: `BTW_TCP_TB_BUF(1, 1) [address] = value;
      6: `BTW_TCP_TB_BUF(1, 2) [address] = value;
      default: `BTW_TCP_TB_BUF(1, 3) [address] = value;
    endcase
  endfunction

  function automatic void flip(int word, int code_bit);
    int row = word / TileDepth;
    int address = word % TileDepth;
    int column = code_bit / TileWidth;
    logic [TileWidth-1:0] value = tile(row, column, address);
    value[code_bit%TileWidth] = ~value[code_bit%TileWidth];
    tile_write(row, column, address, value);
  endfunction

  function automatic logic [CodeBits-1:0] word_value(int word);
    logic [4*TileWidth-1:0] value;
    for (int c = 0; c < 4; c++) value[c*TileWidth+:TileWidth] = tile(word / TileDepth, c, word % TileDepth);
    return value[CodeBits-1:0];
  endfunction
`endif
endinterface
