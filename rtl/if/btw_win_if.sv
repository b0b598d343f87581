interface btw_win_if;
  import btw_pkg::*;

  logic          valid;
  btw_win_item_t item;

  modport win(output valid, output item);
  modport pos(input valid, input item);
endinterface
