interface btw_op_if;
  import btw_pkg::*;

  logic          early_valid;
  btw_op_early_t early;
  logic          late_valid;
  btw_op_late_t  late;

  modport pos(output early_valid, output early, output late_valid, output late);
  modport lot(input early_valid, input early, input late_valid, input late);
endinterface
