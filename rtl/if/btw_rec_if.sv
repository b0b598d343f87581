interface btw_rec_if;
  import btw_pkg::*;

  logic         rec_valid;
  btw_rec_tok_t rec;
  logic         vrd_valid;
  btw_verdict_e vrd;

  modport parse(output rec_valid, output rec, output vrd_valid, output vrd);
  modport win(input rec_valid, input rec, input vrd_valid, input vrd);
endinterface
