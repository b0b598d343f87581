interface btw_ses_if;
  import btw_pkg::*;

  logic         valid;
  logic         ready;
  btw_ses_cmd_t cmd;

  modport ctrl(output valid, input ready, output cmd);
  modport win(input valid, output ready, input cmd);
endinterface
