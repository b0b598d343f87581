// the macro tiles of the option table, position array and lot table, reached by name
`define BTW_TB_OPT(r, c) tb.u_dut.u_opt_tbl.u_ram.g_macro.g_row[r].g_col[c].u_macro.mem
`define BTW_TB_POS(r, c) tb.u_dut.u_pos_mac.u_pipe.u_ram.g_macro.g_row[r].g_col[c].u_macro.mem
`define BTW_TB_LOT(r) tb.u_dut.u_lot_round.u_table.u_ram.g_macro.g_row[r].g_col[0].u_macro.mem
`define BTW_TB_ORD(r, c) tb.u_dut.u_hedge_q.u_order_ram.g_macro.g_row[r].g_col[c].u_macro.mem
`define BTW_TB_FIFO(r) tb.u_dut.u_hedge_q.u_fifo_ram.g_macro.g_row[r].g_col[0].u_macro.mem
`define BTW_TB_EVQ(c) tb.u_dut.u_ctrl.u_evq.u_ram.g_macro.g_row[0].g_col[c].u_macro.mem

interface btw_tb_mem_if;
  localparam int OptTileDepth = 2048;
  localparam int OptTileWidth = 39;
  localparam int PosTileDepth = 128;
  localparam int PosTileWidth = 64;
  localparam int LotTileDepth = 256;
  localparam int OrderTileDepth = 128;
  localparam int OrderTileWidth = 64;
  localparam int FifoTileDepth = 128;
  localparam int FifoWidth = 16;
  localparam int EventTileWidth = 64;
  localparam int EventWidth = 144;

  // option table, 8 rows of 2 columns
  function automatic logic [OptTileWidth-1:0] option_tile(int row, int column, int address);
    case (2 * row + column)
      0: return `BTW_TB_OPT(0, 0) [address];
      1: return `BTW_TB_OPT(0, 1) [address];
      2: return `BTW_TB_OPT(1, 0) [address];
      3: return `BTW_TB_OPT(1, 1) [address];
      4: return `BTW_TB_OPT(2, 0) [address];
      5: return `BTW_TB_OPT(2, 1) [address];
      6: return `BTW_TB_OPT(3, 0) [address];
      7: return `BTW_TB_OPT(3, 1) [address];
      8: return `BTW_TB_OPT(4, 0) [address];
      9: return `BTW_TB_OPT(4, 1) [address];
      10: return `BTW_TB_OPT(5, 0) [address];
      11: return `BTW_TB_OPT(5, 1) [address];
      12: return `BTW_TB_OPT(6, 0) [address];
      13: return `BTW_TB_OPT(6, 1) [address];
      14: return `BTW_TB_OPT(7, 0) [address];
      default: return `BTW_TB_OPT(7, 1) [address];
    endcase
  endfunction

  function automatic void option_tile_write(int row, int column, int address,
                                            logic [OptTileWidth-1:0] value);
    case (2 * row + column)
      0: `BTW_TB_OPT(0, 0) [address] = value;
      1: `BTW_TB_OPT(0, 1) [address] = value;
      2: `BTW_TB_OPT(1, 0) [address] = value;
      3: `BTW_TB_OPT(1, 1) [address] = value;
      4: `BTW_TB_OPT(2, 0) [address] = value;
      5: `BTW_TB_OPT(2, 1) [address] = value;
      6: `BTW_TB_OPT(3, 0) [address] = value;
      7: `BTW_TB_OPT(3, 1) [address] = value;
      8: `BTW_TB_OPT(4, 0) [address] = value;
      9: `BTW_TB_OPT(4, 1) [address] = value;
      10: `BTW_TB_OPT(5, 0) [address] = value;
      11: `BTW_TB_OPT(5, 1) [address] = value;
      12: `BTW_TB_OPT(6, 0) [address] = value;
      13: `BTW_TB_OPT(6, 1) [address] = value;
      14: `BTW_TB_OPT(7, 0) [address] = value;
      default: `BTW_TB_OPT(7, 1) [address] = value;
    endcase
  endfunction

  function automatic logic [2*OptTileWidth-1:0] option_word(int word);
    int row = word / OptTileDepth;
    int address = word % OptTileDepth;
    return {option_tile(row, 1, address), option_tile(row, 0, address)};
  endfunction

  function automatic void option_flip(int word, int bit_index);
    int row = word / OptTileDepth;
    int address = word % OptTileDepth;
    int column = bit_index / OptTileWidth;
    logic [OptTileWidth-1:0] value = option_tile(row, column, address);
    value[bit_index%OptTileWidth] = ~value[bit_index%OptTileWidth];
    option_tile_write(row, column, address, value);
  endfunction

  // position array, 8 rows of 2 columns
  function automatic logic [PosTileWidth-1:0] position_tile(int row, int column, int address);
    case (2 * row + column)
      0: return `BTW_TB_POS(0, 0) [address];
      1: return `BTW_TB_POS(0, 1) [address];
      2: return `BTW_TB_POS(1, 0) [address];
      3: return `BTW_TB_POS(1, 1) [address];
      4: return `BTW_TB_POS(2, 0) [address];
      5: return `BTW_TB_POS(2, 1) [address];
      6: return `BTW_TB_POS(3, 0) [address];
      7: return `BTW_TB_POS(3, 1) [address];
      8: return `BTW_TB_POS(4, 0) [address];
      9: return `BTW_TB_POS(4, 1) [address];
      10: return `BTW_TB_POS(5, 0) [address];
      11: return `BTW_TB_POS(5, 1) [address];
      12: return `BTW_TB_POS(6, 0) [address];
      13: return `BTW_TB_POS(6, 1) [address];
      14: return `BTW_TB_POS(7, 0) [address];
      default: return `BTW_TB_POS(7, 1) [address];
    endcase
  endfunction

  function automatic void position_tile_write(int row, int column, int address,
                                              logic [PosTileWidth-1:0] value);
    case (2 * row + column)
      0: `BTW_TB_POS(0, 0) [address] = value;
      1: `BTW_TB_POS(0, 1) [address] = value;
      2: `BTW_TB_POS(1, 0) [address] = value;
      3: `BTW_TB_POS(1, 1) [address] = value;
      4: `BTW_TB_POS(2, 0) [address] = value;
      5: `BTW_TB_POS(2, 1) [address] = value;
      6: `BTW_TB_POS(3, 0) [address] = value;
      7: `BTW_TB_POS(3, 1) [address] = value;
      8: `BTW_TB_POS(4, 0) [address] = value;
      9: `BTW_TB_POS(4, 1) [address] = value;
      10: `BTW_TB_POS(5, 0) [address] = value;
      11: `BTW_TB_POS(5, 1) [address] = value;
      12: `BTW_TB_POS(6, 0) [address] = value;
      13: `BTW_TB_POS(6, 1) [address] = value;
      14: `BTW_TB_POS(7, 0) [address] = value;
      default: `BTW_TB_POS(7, 1) [address] = value;
    endcase
  endfunction

  function automatic logic [2*PosTileWidth-1:0] position_word(int word);
    int row = word / PosTileDepth;
    int address = word % PosTileDepth;
    return {position_tile(row, 1, address), position_tile(row, 0, address)};
  endfunction

  function automatic void position_flip(int word, int bit_index);
    int row = word / PosTileDepth;
    int address = word % PosTileDepth;
    int column = bit_index / PosTileWidth;
    logic [PosTileWidth-1:0] value = position_tile(row, column, address);
    value[bit_index%PosTileWidth] = ~value[bit_index%PosTileWidth];
    position_tile_write(row, column, address, value);
  endfunction

  // lot table, 4 rows of one column
  function automatic logic [255:0] lot_word(int word);
    int address = word % LotTileDepth;
    case (word / LotTileDepth)
      0: return `BTW_TB_LOT(0) [address];
      1: return `BTW_TB_LOT(1) [address];
      2: return `BTW_TB_LOT(2) [address];
      default: return `BTW_TB_LOT(3) [address];
    endcase
  endfunction

  function automatic void lot_flip(int word, int bit_index);
    int address = word % LotTileDepth;
    logic [255:0] value = lot_word(word);
    value[bit_index] = ~value[bit_index];
    case (word / LotTileDepth)
      0: `BTW_TB_LOT(0) [address] = value;
      1: `BTW_TB_LOT(1) [address] = value;
      2: `BTW_TB_LOT(2) [address] = value;
      default: `BTW_TB_LOT(3) [address] = value;
    endcase
  endfunction

  // unstarted orders, 8 rows of 2 columns, one word per underlying
  function automatic logic [OrderTileWidth-1:0] order_tile(int row, int column, int address);
    case (2 * row + column)
      0: return `BTW_TB_ORD(0, 0) [address];
      1: return `BTW_TB_ORD(0, 1) [address];
      2: return `BTW_TB_ORD(1, 0) [address];
      3: return `BTW_TB_ORD(1, 1) [address];
      4: return `BTW_TB_ORD(2, 0) [address];
      5: return `BTW_TB_ORD(2, 1) [address];
      6: return `BTW_TB_ORD(3, 0) [address];
      7: return `BTW_TB_ORD(3, 1) [address];
      8: return `BTW_TB_ORD(4, 0) [address];
      9: return `BTW_TB_ORD(4, 1) [address];
      10: return `BTW_TB_ORD(5, 0) [address];
      11: return `BTW_TB_ORD(5, 1) [address];
      12: return `BTW_TB_ORD(6, 0) [address];
      13: return `BTW_TB_ORD(6, 1) [address];
      14: return `BTW_TB_ORD(7, 0) [address];
      default: return `BTW_TB_ORD(7, 1) [address];
    endcase
  endfunction

  function automatic void order_tile_write(int row, int column, int address,
                                           logic [OrderTileWidth-1:0] value);
    case (2 * row + column)
      0: `BTW_TB_ORD(0, 0) [address] = value;
      1: `BTW_TB_ORD(0, 1) [address] = value;
      2: `BTW_TB_ORD(1, 0) [address] = value;
      3: `BTW_TB_ORD(1, 1) [address] = value;
      4: `BTW_TB_ORD(2, 0) [address] = value;
      5: `BTW_TB_ORD(2, 1) [address] = value;
      6: `BTW_TB_ORD(3, 0) [address] = value;
      7: `BTW_TB_ORD(3, 1) [address] = value;
      8: `BTW_TB_ORD(4, 0) [address] = value;
      9: `BTW_TB_ORD(4, 1) [address] = value;
      10: `BTW_TB_ORD(5, 0) [address] = value;
      11: `BTW_TB_ORD(5, 1) [address] = value;
      12: `BTW_TB_ORD(6, 0) [address] = value;
      13: `BTW_TB_ORD(6, 1) [address] = value;
      14: `BTW_TB_ORD(7, 0) [address] = value;
      default: `BTW_TB_ORD(7, 1) [address] = value;
    endcase
  endfunction

  function automatic void order_flip(int und, int bit_index);
    int row = und / OrderTileDepth;
    int address = und % OrderTileDepth;
    int column = bit_index / OrderTileWidth;
    logic [OrderTileWidth-1:0] value = order_tile(row, column, address);
    value[bit_index%OrderTileWidth] = ~value[bit_index%OrderTileWidth];
    order_tile_write(row, column, address, value);
  endfunction

  // queue of underlyings, 8 rows of one column, one word per queue slot
  function automatic logic [FifoWidth-1:0] fifo_word(int slot);
    int address = slot % FifoTileDepth;
    case (slot / FifoTileDepth)
      0: return `BTW_TB_FIFO(0) [address][FifoWidth-1:0];
      1: return `BTW_TB_FIFO(1) [address][FifoWidth-1:0];
      2: return `BTW_TB_FIFO(2) [address][FifoWidth-1:0];
      3: return `BTW_TB_FIFO(3) [address][FifoWidth-1:0];
      4: return `BTW_TB_FIFO(4) [address][FifoWidth-1:0];
      5: return `BTW_TB_FIFO(5) [address][FifoWidth-1:0];
      6: return `BTW_TB_FIFO(6) [address][FifoWidth-1:0];
      default: return `BTW_TB_FIFO(7) [address][FifoWidth-1:0];
    endcase
  endfunction

  function automatic void fifo_flip(int slot, int bit_index);
    int address = slot % FifoTileDepth;
    case (slot / FifoTileDepth)
      0: `BTW_TB_FIFO(0) [address][bit_index] = ~`BTW_TB_FIFO(0) [address][bit_index];
      1: `BTW_TB_FIFO(1) [address][bit_index] = ~`BTW_TB_FIFO(1) [address][bit_index];
      2: `BTW_TB_FIFO(2) [address][bit_index] = ~`BTW_TB_FIFO(2) [address][bit_index];
      3: `BTW_TB_FIFO(3) [address][bit_index] = ~`BTW_TB_FIFO(3) [address][bit_index];
      4: `BTW_TB_FIFO(4) [address][bit_index] = ~`BTW_TB_FIFO(4) [address][bit_index];
      5: `BTW_TB_FIFO(5) [address][bit_index] = ~`BTW_TB_FIFO(5) [address][bit_index];
      6: `BTW_TB_FIFO(6) [address][bit_index] = ~`BTW_TB_FIFO(6) [address][bit_index];
      default: `BTW_TB_FIFO(7) [address][bit_index] = ~`BTW_TB_FIFO(7) [address][bit_index];
    endcase
  endfunction

  // event queue, one row of 3 columns
  function automatic logic [EventWidth-1:0] event_word(int address);
    logic [3*EventTileWidth-1:0] value = {
      `BTW_TB_EVQ(2) [address], `BTW_TB_EVQ(1) [address], `BTW_TB_EVQ(0) [address]
    };
    return value[EventWidth-1:0];
  endfunction

  function automatic void event_flip(int address, int bit_index);
    int offset = bit_index % EventTileWidth;
    case (bit_index / EventTileWidth)
      0: `BTW_TB_EVQ(0) [address][offset] = ~`BTW_TB_EVQ(0) [address][offset];
      1: `BTW_TB_EVQ(1) [address][offset] = ~`BTW_TB_EVQ(1) [address][offset];
      default: `BTW_TB_EVQ(2) [address][offset] = ~`BTW_TB_EVQ(2) [address][offset];
    endcase
  endfunction
endinterface

`undef BTW_TB_OPT
`undef BTW_TB_POS
`undef BTW_TB_LOT
`undef BTW_TB_ORD
`undef BTW_TB_FIFO
`undef BTW_TB_EVQ
