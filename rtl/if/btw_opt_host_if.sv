interface btw_opt_host_if;
  import btw_pkg::*;

  logic                            valid;
  logic                            ready;
  logic                            write;
  logic           [OptIdWidth-1:0] opt_id;
  btw_opt_entry_t                  entry;
  logic                            rsp_valid;
  btw_opt_entry_t                  rsp_entry;
  logic                            rsp_index_err;
  logic                            rsp_units_err;

  modport ctrl(
      output valid,
      input ready,
      output write,
      output opt_id,
      output entry,
      input rsp_valid,
      input rsp_entry,
      input rsp_index_err,
      input rsp_units_err
  );
  modport tbl(
      input valid,
      output ready,
      input write,
      input opt_id,
      input entry,
      output rsp_valid,
      output rsp_entry,
      output rsp_index_err,
      output rsp_units_err
  );
endinterface
