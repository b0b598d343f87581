interface btw_lkp_if;
  import btw_pkg::*;

  logic                          req_valid;
  logic         [OptIdWidth-1:0] req_opt_id;
  logic                          rsp_valid;
  btw_opt_rsp_t                  rsp;

  modport win(output req_valid, output req_opt_id);
  modport tbl(input req_valid, input req_opt_id, output rsp_valid, output rsp);
  modport pos(input rsp_valid, input rsp);
endinterface
