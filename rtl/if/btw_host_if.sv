interface btw_host_if;
  import btw_pkg::*;

  logic          op_valid;
  logic          op_ready;
  btw_host_op_t  op;
  logic          rsp_valid;
  btw_host_rsp_t rsp;

  modport ctrl(output op_valid, input op_ready, output op, input rsp_valid, input rsp);
  modport pos(input op_valid, output op_ready, input op);
  modport lot(output rsp_valid, output rsp);
endinterface
