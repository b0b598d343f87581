// The netlist is flat, so the macro tiles are not under the paths of the RTL,
// and a test that reads or flips stored words stops at its first access.
interface btw_tb_mem_if;
  function automatic void refuse(string what);
    $fatal(1, "%s: stored words are not reached by name in the netlist", what);
  endfunction

  function automatic logic [77:0] option_word(int word);
    refuse("option_word");
    return 'x;
  endfunction

  function automatic void option_flip(int word, int bit_index);
    refuse("option_flip");
  endfunction

  function automatic logic [127:0] position_word(int word);
    refuse("position_word");
    return 'x;
  endfunction

  function automatic void position_flip(int word, int bit_index);
    refuse("position_flip");
  endfunction

  function automatic logic [255:0] lot_word(int word);
    refuse("lot_word");
    return 'x;
  endfunction

  function automatic void lot_flip(int word, int bit_index);
    refuse("lot_flip");
  endfunction

  function automatic void order_flip(int und, int bit_index);
    refuse("order_flip");
  endfunction

  function automatic logic [15:0] fifo_word(int slot);
    refuse("fifo_word");
    return 'x;
  endfunction

  function automatic void fifo_flip(int slot, int bit_index);
    refuse("fifo_flip");
  endfunction

  function automatic logic [143:0] event_word(int address);
    refuse("event_word");
    return 'x;
  endfunction

  function automatic void event_flip(int address, int bit_index);
    refuse("event_flip");
  endfunction
endinterface
