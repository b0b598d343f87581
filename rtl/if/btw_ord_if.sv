interface btw_ord_if;
  import btw_pkg::*;

  logic                      start;
  btw_order_t                order;
  logic                      busy;
  logic                      done;
  logic                      done_commit;
  logic       [UndWidth-1:0] done_und;

  modport queue(
      output start,
      output order,
      input busy,
      input done,
      input done_commit,
      input done_und
  );
  modport tx(
      input start,
      input order,
      output busy,
      output done,
      output done_commit,
      output done_und
  );
endinterface
