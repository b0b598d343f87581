module btw_ctrl_unit_stub
  import btw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    btw_ses_if.win      ses,
    btw_opt_host_if.tbl opt,
    btw_host_if         host
);

  typedef struct packed {
    logic                  write;
    logic [OptIdWidth-1:0] opt_id;
    btw_opt_entry_t        entry;
  } opt_req_t;

  typedef struct packed {
    btw_opt_entry_t entry;
    logic           index_err;
    logic           units_err;
  } opt_rsp_t;

  typedef struct {
    longint        due;
    btw_host_rsp_t rsp;
  } pending_rsp_t;

  // knobs set by the test
  int ready_percent = 70;
  int host_ready_percent = 70;
  int host_latency = 8;
  int opt_latency_max = 4;

  // what the controller issued and what it was told
  btw_ses_cmd_t ses_log[$];
  opt_req_t opt_log[$];
  opt_rsp_t opt_rsp_log[$];
  btw_host_op_t host_log[$];
  btw_host_rsp_t host_rsp_log[$];

  longint cycle;
  pending_rsp_t host_pipe[$];
  longint last_due;
  int opt_countdown;
  opt_rsp_t opt_next;

  function automatic logic chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic btw_host_rsp_t respond(btw_host_op_t op);
    btw_host_rsp_t rsp;
    rsp.kind = op.kind;
    rsp.und = op.und;
    rsp.result = op.kind == OP_LOT_WRITE && op.lot_reject != LOT_REJ_NONE ? RES_REJECTED : RES_OK;
    rsp.pos.residual = {$urandom(), $urandom()};
    rsp.pos.net_hedge = {16'($urandom()), $urandom()};
    rsp.frozen = 1'($urandom());
    rsp.lot.lot = 16'($urandom());
    rsp.lot.mode = btw_round_e'($urandom_range(2, 0));
    rsp.lot.recip = {1'($urandom()), $urandom()};
    rsp.lot.band = $urandom();
    rsp.lot.order_cap = 16'($urandom());
    rsp.lot.pos_cap = $urandom();
    rsp.lot.instrument = $urandom();
    return rsp;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      last_due = 0;
      host_pipe.delete();
      opt_countdown = 0;
      ses.ready <= 1'b0;
      opt.ready <= 1'b0;
      opt.rsp_valid <= 1'b0;
      opt.rsp_entry <= '0;
      opt.rsp_index_err <= 1'b0;
      opt.rsp_units_err <= 1'b0;
      host.op_ready <= 1'b0;
      host.rsp_valid <= 1'b0;
      host.rsp <= '0;
    end else begin
      cycle++;

      // session commands
      if (ses.valid && ses.ready) ses_log.push_back(ses.cmd);
      ses.ready <= chance(ready_percent);

      // option table, one read answered at a time
      opt.rsp_valid <= 1'b0;
      if (opt_countdown > 0) begin
        opt_countdown--;
        if (opt_countdown == 0) begin
          opt.rsp_valid <= 1'b1;
          opt.rsp_entry <= opt_next.entry;
          opt.rsp_index_err <= opt_next.index_err;
          opt.rsp_units_err <= opt_next.units_err;
          opt_rsp_log.push_back(opt_next);
        end
      end
      if (opt.valid && opt.ready) begin
        opt_log.push_back({opt.write, opt.opt_id, opt.entry});
        if (!opt.write) begin
          opt_next.entry = {1'($urandom()), 10'($urandom()), $urandom()};
          opt_next.index_err = 1'($urandom());
          opt_next.units_err = 1'($urandom());
          opt_countdown = $urandom_range(opt_latency_max, 1);
        end
      end
      opt.ready <= chance(ready_percent);

      // position and lot pipeline, answered in issue order
      if (host.op_valid && host.op_ready) begin
        pending_rsp_t entry;
        host_log.push_back(host.op);
        entry.rsp = respond(host.op);
        entry.due = cycle + longint'(host_latency);
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        host_pipe.push_back(entry);
      end
      host.rsp_valid <= 1'b0;
      if (host_pipe.size() != 0 && host_pipe[0].due <= cycle) begin
        host.rsp_valid <= 1'b1;
        host.rsp <= host_pipe[0].rsp;
        host_rsp_log.push_back(host_pipe[0].rsp);
        void'(host_pipe.pop_front());
      end
      host.op_ready <= chance(host_ready_percent);
    end
  end

  function automatic void clear_logs();
    ses_log.delete();
    opt_log.delete();
    opt_rsp_log.delete();
    host_log.delete();
    host_rsp_log.delete();
  endfunction

endmodule
