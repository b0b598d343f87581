module btw_opt_tbl_chk
  import btw_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the properties read only some fields of each struct
    input logic                            clk,
    input logic                            rst_n,
    input logic                            req_valid,
    input logic                            rsp_valid,
    input btw_opt_rsp_t                    rsp,
    input logic                            host_valid,
    input logic                            host_ready,
    input logic                            host_write,
    input logic           [OptIdWidth-1:0] host_opt_id,
    input btw_opt_entry_t                  host_entry,
    input logic                            host_rsp_valid,
    input logic                            init_busy,
    input logic                            wb_go,
    input logic                            scrub_go,
    input logic                            corr_inc,
    input logic                            uncorr_inc
    // verilator lint_on UNUSEDSIGNAL
);

  // lookups win the port and answer after a fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !init_busy |-> ##OptLookupLatency rsp_valid)
  else $error("btw_opt_tbl_chk: lookup not answered after %0d cycles", OptLookupLatency);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
      req_valid && !init_busy, OptLookupLatency
  ))
  else $error("btw_opt_tbl_chk: response without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !$isunknown(rsp))
  else $error("btw_opt_tbl_chk: unknown lookup response");

  // host port
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ready |-> host_valid && !req_valid && !init_busy)
  else $error("btw_opt_tbl_chk: host served while the port was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && !host_ready |=> host_valid && $stable(
      {host_write, host_opt_id, host_entry}
  ))
  else $error("btw_opt_tbl_chk: host request changed before it was served");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_ready && !host_write |-> ##OptLookupLatency host_rsp_valid)
  else $error("btw_opt_tbl_chk: host read not answered");

  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> $past(
      host_ready && !host_write, OptLookupLatency
  ))
  else $error("btw_opt_tbl_chk: host response without a read");

  // background work only in idle port cycles
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_go || scrub_go) |-> !req_valid && !host_valid && !init_busy)
  else $error("btw_opt_tbl_chk: write-back or scrub took a busy port");

  assert property (@(posedge clk) disable iff (!rst_n) !(wb_go && scrub_go))
  else $error("btw_opt_tbl_chk: write-back and scrub in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rsp_valid, host_ready, host_rsp_valid, init_busy, corr_inc, uncorr_inc}
  ))
  else $error("btw_opt_tbl_chk: unknown control output");

endmodule

bind btw_opt_tbl btw_opt_tbl_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (lkp.req_valid),
    .rsp_valid     (lkp.rsp_valid),
    .rsp           (lkp.rsp),
    .host_valid    (host.valid),
    .host_ready    (host.ready),
    .host_write    (host.write),
    .host_opt_id   (host.opt_id),
    .host_entry    (host.entry),
    .host_rsp_valid(host.rsp_valid),
    .init_busy     (init_busy),
    .wb_go         (wb_go),
    .scrub_go      (scrub_go),
    .corr_inc      (corr_inc),
    .uncorr_inc    (uncorr_inc)
);
