interface btw_dep_if;
  import btw_pkg::*;

  logic [UndoEntries-1:0]               pending;
  logic [UndoEntries-1:0]               failed;
  logic [UndoEntries-1:0][UndWidth-1:0] und;

  modport pos(output pending, output failed, output und);
  modport tx(input pending, input failed, input und);
endinterface
