module btw_tcp_conn_sweep
  import btw_tcp_pkg::*;
  import btw_tcp_conn_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  btw_tcp_conn_cfg_t  [NumConns-1:0]                  cfg,
    input  btw_tcp_state_e     [NumConns-1:0]                  state,
    input  logic               [NumConns-1:0]                  timer_run,
    input  logic               [NumConns-1:0][   RtoWidth-1:0] timer_count,
    input  logic               [NumConns-1:0][   RtoWidth-1:0] rto,
    input  logic               [NumConns-1:0][ RetryWidth-1:0] retries,
    input  logic               [NumConns-1:0][  OwedWidth-1:0] owed,
    input  logic               [NumConns-1:0]                  fin_known,
    input  logic               [NumConns-1:0]                  fin_asked,
    input  logic               [NumConns-1:0]                  fin_sent,
    input  logic               [NumConns-1:0][   SeqWidth-1:0] fin_seq,
    input  logic               [NumConns-1:0][   SeqWidth-1:0] una,
    input  logic               [NumConns-1:0][WindowWidth-1:0] wnd,
    input  logic               [NumConns-1:0][   SeqWidth-1:0] max,
    input  logic               [NumConns-1:0][   SeqWidth-1:0] sch,
    input  logic               [NumConns-1:0][   SeqWidth-1:0] nxt,
    input  logic               [NumConns-1:0]                  msg_pending,
    input  logic               [NumConns-1:0]                  touched,
    output btw_tcp_sweep_act_t                                 act
);

  logic [ConnWidth-1:0] index;

  // read stage
  logic read_valid;
  logic [ConnWidth-1:0] read_conn;
  logic read_touched;
  btw_tcp_state_e read_state;
  logic read_run;
  logic [RtoWidth-1:0] read_count;
  logic [RtoWidth-1:0] read_rto;
  logic [RtoWidth-1:0] read_rto_init;
  logic [RtoWidth-1:0] read_backoff;
  logic [RetryWidth-1:0] read_retries;
  logic read_retry_out;
  logic [OwedWidth-1:0] read_owed;
  logic read_fin_asked;
  logic read_fin_sent;
  logic read_fin_ready;
  logic read_data_unacked;
  logic read_deferred;
  logic read_window_zero;
  logic [SeqWidth-1:0] read_rst_seq;

  // decision stage
  logic fin_out;
  logic zero_wait;
  logic needed;
  logic expired;
  logic [RtoWidth-1:0] count_left;

  always_ff @(posedge clk) begin
    if (!rst_n) index <= '0;
    else index <= index + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_conn <= '0;
      read_touched <= 1'b0;
      read_state <= StClosed;
      read_run <= 1'b0;
      read_count <= '0;
      read_rto <= '0;
      read_rto_init <= '0;
      read_backoff <= '0;
      read_retries <= '0;
      read_retry_out <= 1'b0;
      read_owed <= '0;
      read_fin_asked <= 1'b0;
      read_fin_sent <= 1'b0;
      read_fin_ready <= 1'b0;
      read_data_unacked <= 1'b0;
      read_deferred <= 1'b0;
      read_window_zero <= 1'b0;
      read_rst_seq <= '0;
    end else begin
      read_valid <= 1'b1;
      read_conn <= index;
      read_touched <= touched[index];
      read_state <= state[index];
      read_run <= timer_run[index];
      read_count <= timer_count[index];
      read_rto <= rto[index];
      read_rto_init <= cfg[index].rto_init;
      read_backoff <= rto[index][RtoWidth-1] || {rto[index][RtoWidth-2:0], 1'b0} > cfg[index].rto_max ?
          cfg[index].rto_max : {rto[index][RtoWidth-2:0], 1'b0};
      read_retries <= retries[index];
      read_retry_out <= retries[index] >= cfg[index].retry_limit;
      read_owed <= owed[index];
      read_fin_asked <= fin_asked[index];
      read_fin_sent <= fin_sent[index];
      read_fin_ready <= fin_known[index] && max[index] == fin_seq[index] &&
          sch[index] == fin_seq[index];
      read_data_unacked <= seq_lt(una[index], max[index]);
      read_deferred <= seq_lt(sch[index], nxt[index]) && !msg_pending[index];
      read_window_zero <= wnd[index] == '0;
      read_rst_seq <= state[index] == StSynSent ? cfg[index].iss + 1'b1 :
          max[index] + SeqWidth'(fin_sent[index]);
    end
  end

  assign fin_out = read_fin_sent && fin_state(read_state);
  assign zero_wait = synchronized(
      read_state
  ) && read_window_zero && read_deferred && !read_data_unacked && !read_fin_sent;
  assign needed = read_state == StSynSent || (synchronized(
      read_state
  ) && read_data_unacked) || fin_out || zero_wait;
  assign expired = read_run && read_owed != '0 && read_count <= RtoWidth'(read_owed);
  assign count_left = read_count - RtoWidth'(read_owed);

  // a visit whose connection changed since its read is skipped, and the next one catches up
  always_comb begin
    act = '0;
    act.valid = read_valid && !read_touched && !touched[read_conn];
    act.conn = read_conn;
    act.ticks_used = read_owed;
    act.timer_run = read_run;
    act.timer_count = read_count;
    act.rto = read_rto;
    act.retries = read_retries;
    act.rst_kind = read_state == StSynSent ? CtlRst : CtlRstAck;
    act.rst_seq = read_rst_seq;

    if (read_state == StClosed) begin
      act.timer_run = 1'b0;
    end else if (read_state == StTimeWait) begin
      if (expired) begin
        act.timer_run = 1'b0;
        act.close = 1'b1;
        act.reason = CloseNormal;
      end else if (read_run) begin
        act.timer_count = count_left;
      end
    end else if (!needed) begin
      // an idle timer starts again from RTO_INIT, also after probes backed it off
      act.timer_run = 1'b0;
      act.rto = read_rto_init;
    end else if (!read_run) begin
      act.timer_run   = 1'b1;
      act.timer_count = read_rto;
    end else if (!expired) begin
      act.timer_count = count_left;
    end else if (zero_wait) begin
      act.probe = 1'b1;
      act.rto = read_backoff;
      act.timer_count = read_backoff;
    end else if (read_retry_out) begin
      act.timer_run = 1'b0;
      act.close = 1'b1;
      act.reason = CloseRetryLimit;
      act.rst = 1'b1;
    end else begin
      act.retries = read_retries + 1'b1;
      act.rto = read_backoff;
      act.timer_count = read_backoff;
      if (read_state == StSynSent) act.ctl_syn = 1'b1;
      else if (read_data_unacked) act.retrans = 1'b1;
      else act.ctl_fin = 1'b1;
    end

    // the FIN goes once every committed byte has been sent
    if (fin_state(read_state) && read_fin_ready && !read_fin_asked && !act.close) begin
      act.ctl_fin   = 1'b1;
      act.fin_asked = 1'b1;
    end
  end

endmodule
