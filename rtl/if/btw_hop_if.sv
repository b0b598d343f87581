interface btw_hop_if;
  import btw_pkg::*;

  logic          valid;
  btw_hedge_op_t op;

  modport src(output valid, output op);
  modport pos(input valid, input op);
endinterface
