module btw_tcp_conn
  import btw_tcp_pkg::*;
  import btw_tcp_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    btw_tcp_view_if.conn   view,
    btw_tcp_seg_if.conn    seg,
    btw_tcp_resend_if.conn resend,
    btw_tcp_ctl_if.conn    ctl,
    btw_tcp_stop_if.conn   stop,
    btw_tcp_cmd_if.conn    cmd,
    btw_tcp_evt_if.src     evt
);

  localparam logic [OwedWidth-1:0] OwedMax = '1;

  // connection state
  btw_tcp_state_e [NumConns-1:0] state_q;
  btw_tcp_state_e [NumConns-1:0] state_d;
  logic [NumConns-1:0][SeqWidth-1:0] una_q;
  logic [NumConns-1:0][SeqWidth-1:0] una_d;
  logic [NumConns-1:0][WindowWidth-1:0] wnd_q;
  logic [NumConns-1:0][WindowWidth-1:0] wnd_d;
  logic [NumConns-1:0][MssWidth-1:0] mss_q;
  logic [NumConns-1:0][MssWidth-1:0] mss_d;
  logic [NumConns-1:0][SeqWidth-1:0] wl1_q;
  logic [NumConns-1:0][SeqWidth-1:0] wl1_d;
  logic [NumConns-1:0][SeqWidth-1:0] wl2_q;
  logic [NumConns-1:0][SeqWidth-1:0] wl2_d;

  // duplicate ACKs and recovery
  logic [NumConns-1:0][DupCountWidth-1:0] dup_q;
  logic [NumConns-1:0][DupCountWidth-1:0] dup_d;
  logic [NumConns-1:0] in_recovery_q;
  logic [NumConns-1:0] in_recovery_d;
  logic [NumConns-1:0][SeqWidth-1:0] recover_q;
  logic [NumConns-1:0][SeqWidth-1:0] recover_d;

  // FIN
  logic [NumConns-1:0][SeqWidth-1:0] fin_seq_q;
  logic [NumConns-1:0][SeqWidth-1:0] fin_seq_d;
  logic [NumConns-1:0] fin_known_q;
  logic [NumConns-1:0] fin_known_d;
  logic [NumConns-1:0] fin_asked_q;
  logic [NumConns-1:0] fin_asked_d;
  logic [NumConns-1:0] fin_sent_q;
  logic [NumConns-1:0] fin_sent_d;

  // timers
  logic [NumConns-1:0] timer_run_q;
  logic [NumConns-1:0] timer_run_d;
  logic [NumConns-1:0][RtoWidth-1:0] timer_count_q;
  logic [NumConns-1:0][RtoWidth-1:0] timer_count_d;
  logic [NumConns-1:0][RtoWidth-1:0] rto_q;
  logic [NumConns-1:0][RtoWidth-1:0] rto_d;
  logic [NumConns-1:0][RetryWidth-1:0] retries_q;
  logic [NumConns-1:0][RetryWidth-1:0] retries_d;
  logic [NumConns-1:0][OwedWidth-1:0] owed_q;
  logic [NumConns-1:0][OwedWidth-1:0] owed_d;

  // requests to the other units
  logic [NumConns-1:0] retrans_need_q;
  logic [NumConns-1:0] retrans_need_d;
  logic [NumConns-1:0] probe_need_q;
  logic [NumConns-1:0] probe_need_d;
  logic [NumConns-1:0] ctl_need_q;
  logic [NumConns-1:0] ctl_need_d;
  btw_tcp_ctl_e [NumConns-1:0] ctl_kind_q;
  btw_tcp_ctl_e [NumConns-1:0] ctl_kind_d;
  logic [NumConns-1:0] rst_need_q;
  logic [NumConns-1:0] rst_need_d;
  btw_tcp_ctl_e [NumConns-1:0] rst_kind_q;
  btw_tcp_ctl_e [NumConns-1:0] rst_kind_d;
  logic [NumConns-1:0][SeqWidth-1:0] rst_seq_q;
  logic [NumConns-1:0][SeqWidth-1:0] rst_seq_d;
  logic [NumConns-1:0] stop_need_q;
  logic [NumConns-1:0] stop_need_d;
  btw_tcp_stop_e [NumConns-1:0] stop_kind_q;
  btw_tcp_stop_e [NumConns-1:0] stop_kind_d;
  logic [NumConns-1:0] stop_busy_q;
  logic [NumConns-1:0] stop_busy_d;
  logic [NumConns-1:0] close_evt_q;
  logic [NumConns-1:0] close_evt_d;
  btw_tcp_close_reason_e [NumConns-1:0] close_reason_q;
  btw_tcp_close_reason_e [NumConns-1:0] close_reason_d;

  // this cycle's sources
  logic [NumConns-1:0][SeqWidth-1:0] sent_max;
  btw_tcp_seg_act_t seg_act;
  btw_tcp_sweep_act_t sweep_act;
  logic [NumConns-1:0] touched;
  logic cmd_accept;
  logic cmd_open;
  logic cmd_close;
  logic cmd_abort;
  btw_tcp_state_e cmd_state;
  logic [SeqWidth-1:0] cmd_rst_seq;
  logic buf_error;
  logic [SeqWidth-1:0] buf_rst_seq;
  logic seg_apply;
  logic resend_served;
  logic [ConnWidth-1:0] resend_served_conn;
  btw_tcp_resend_e resend_served_kind;
  logic ctl_taken;
  logic [ConnWidth-1:0] ctl_taken_conn;
  logic ctl_taken_rst;
  logic fin_handed;
  logic stop_taken;
  logic [ConnWidth-1:0] stop_taken_conn;
  logic closed_evt_valid;
  btw_tcp_event_t closed_evt;
  // verilator lint_off UNUSEDSIGNAL
  // visible to the bound checker only
  logic evt_lost;
  // verilator lint_on UNUSEDSIGNAL

  // RST sequence number: ISS + 1 before the SYN-ACK, MAX and the FIN after it
  function automatic logic [SeqWidth-1:0] rst_seq_of(
      input btw_tcp_state_e state, input logic [SeqWidth-1:0] iss, input logic [SeqWidth-1:0] max,
      input logic fin_sent);
    if (state == StSynSent) return iss + 1'b1;
    return max + SeqWidth'(fin_sent);
  endfunction

  assign sent_max  = view.max;

  // commands
  assign cmd_state = state_q[cmd.conn_id];

  always_comb begin
    case (cmd.cmd)
      CmdOpen:  cmd_accept = cmd_state == StClosed;
      CmdClose: cmd_accept = cmd_state == StEstablished || cmd_state == StCloseWait;
      CmdAbort: cmd_accept = cmd_state != StClosed;
      default:  cmd_accept = 1'b0;
    endcase
  end

  assign cmd.accept = cmd.valid && cmd_accept;
  assign cmd_open = cmd.accept && cmd.cmd == CmdOpen;
  assign cmd_close = cmd.accept && cmd.cmd == CmdClose;
  assign cmd_abort = cmd.accept && cmd.cmd == CmdAbort;
  assign cmd_rst_seq = rst_seq_of(
      cmd_state, view.cfg[cmd.conn_id].iss, sent_max[cmd.conn_id], fin_sent_q[cmd.conn_id]
  );

  // send buffer errors close a connection that is still open
  assign buf_error = resend.error && state_q[resend.error_conn] != StClosed;
  assign buf_rst_seq = rst_seq_of(
      state_q[resend.error_conn],
      view.cfg[resend.error_conn].iss,
      sent_max[resend.error_conn],
      fin_sent_q[resend.error_conn]
  );

  btw_tcp_conn_seg u_seg (
      .clk        (clk),
      .rst_n      (rst_n),
      .seg_valid  (seg.valid),
      .seg_in     (seg.seg),
      .state      (state_q),
      .una        (una_q),
      .wnd        (wnd_q),
      .wl1        (wl1_q),
      .wl2        (wl2_q),
      .recover    (recover_q),
      .dup_count  (dup_q),
      .in_recovery(in_recovery_q),
      .fin_sent   (fin_sent_q),
      .max        (view.max),
      .rcv_nxt    (view.rcv_nxt),
      .act        (seg_act)
  );

  // an abort or a buffer error in the same cycle closes the connection instead
  assign seg_apply = seg_act.valid &&
      !(cmd_abort && cmd.conn_id == seg_act.conn) &&
      !(buf_error && resend.error_conn == seg_act.conn);

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      touched[c] = (seg_act.valid && seg_act.conn == ConnWidth'(c)) ||
          (cmd.accept && cmd.conn_id == ConnWidth'(c)) ||
          (buf_error && resend.error_conn == ConnWidth'(c));
    end
  end

  btw_tcp_conn_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (view.cfg),
      .state      (state_q),
      .timer_run  (timer_run_q),
      .timer_count(timer_count_q),
      .rto        (rto_q),
      .retries    (retries_q),
      .owed       (owed_q),
      .fin_known  (fin_known_q),
      .fin_asked  (fin_asked_q),
      .fin_sent   (fin_sent_q),
      .fin_seq    (fin_seq_q),
      .una        (una_q),
      .wnd        (wnd_q),
      .max        (view.max),
      .sch        (view.sch),
      .nxt        (view.nxt),
      .msg_pending(view.msg_pending),
      .touched    (touched),
      .act        (sweep_act)
  );

  btw_tcp_conn_resend u_resend (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (state_q),
      .una         (una_q),
      .wnd         (wnd_q),
      .mss         (mss_q),
      .max         (view.max),
      .sch         (view.sch),
      .nxt         (view.nxt),
      .msg_pending (view.msg_pending),
      .open_valid  (view.open_valid),
      .open_conn   (view.open_conn),
      .open_nxt    (view.cfg[view.open_conn].iss + 1'b1),
      .retrans_need(retrans_need_q),
      .probe_need  (probe_need_q),
      .inject      (seg_apply && seg_act.retrans),
      .inject_conn (seg_act.conn),
      .served      (resend_served),
      .served_conn (resend_served_conn),
      .served_kind (resend_served_kind),
      .resend      (resend)
  );

  // the CLOSED event waits for the final NXT of the last stop
  assign closed_evt_valid = stop.done && close_evt_q[stop.done_conn] && !stop_need_q[stop.done_conn];
  assign closed_evt = '{
          code: EvtClosed,
          conn: stop.done_conn,
          reason: close_reason_q[stop.done_conn],
          value: stop.done_nxt
      };

  btw_tcp_conn_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (view.cfg),
      .max             (view.max),
      .fin_sent        (fin_sent_q),
      .fin_seq         (fin_seq_q),
      .rst_need        (rst_need_q),
      .rst_kind        (rst_kind_q),
      .rst_seq         (rst_seq_q),
      .ctl_need        (ctl_need_q),
      .ctl_kind        (ctl_kind_q),
      .stop_need       (stop_need_q),
      .stop_kind       (stop_kind_q),
      .stop_busy       (stop_busy_q),
      .seg_evt_valid   (seg_apply && seg_act.evt_valid),
      .seg_evt         (seg_act.evt),
      .closed_evt_valid(closed_evt_valid),
      .closed_evt      (closed_evt),
      .ctl_taken       (ctl_taken),
      .ctl_taken_conn  (ctl_taken_conn),
      .ctl_taken_rst   (ctl_taken_rst),
      .stop_taken      (stop_taken),
      .stop_taken_conn (stop_taken_conn),
      .evt_lost        (evt_lost),
      .ctl             (ctl),
      .stop            (stop),
      .evt             (evt)
  );

  assign fin_handed = ctl.valid && ctl.ready && ctl.kind == CtlFin;

  // next state of every connection: handshakes, then the timer visit, the
  // segment, a buffer error and the command, each later one on top
  always_comb begin
    state_d = state_q;
    una_d = una_q;
    wnd_d = wnd_q;
    mss_d = mss_q;
    wl1_d = wl1_q;
    wl2_d = wl2_q;
    dup_d = dup_q;
    in_recovery_d = in_recovery_q;
    recover_d = recover_q;
    fin_seq_d = fin_seq_q;
    fin_known_d = fin_known_q;
    fin_asked_d = fin_asked_q;
    fin_sent_d = fin_sent_q;
    timer_run_d = timer_run_q;
    timer_count_d = timer_count_q;
    rto_d = rto_q;
    retries_d = retries_q;
    owed_d = owed_q;
    retrans_need_d = retrans_need_q;
    probe_need_d = probe_need_q;
    ctl_need_d = ctl_need_q;
    ctl_kind_d = ctl_kind_q;
    rst_need_d = rst_need_q;
    rst_kind_d = rst_kind_q;
    rst_seq_d = rst_seq_q;
    stop_need_d = stop_need_q;
    stop_kind_d = stop_kind_q;
    stop_busy_d = stop_busy_q;
    close_evt_d = close_evt_q;
    close_reason_d = close_reason_q;

    for (int c = 0; c < NumConns; c++) begin
      logic close;
      btw_tcp_close_reason_e reason;
      btw_tcp_stop_e close_stop;
      logic [OwedWidth:0] owed_sum;

      close = 1'b0;
      reason = CloseNormal;
      close_stop = StopClosed;

      // handshakes and answers
      if (ctl_taken && ctl_taken_conn == ConnWidth'(c)) begin
        if (ctl_taken_rst) rst_need_d[c] = 1'b0;
        else ctl_need_d[c] = 1'b0;
      end
      if (fin_handed && ctl.conn_id == ConnWidth'(c)) fin_sent_d[c] = 1'b1;
      if (stop_taken && stop_taken_conn == ConnWidth'(c)) begin
        stop_need_d[c] = 1'b0;
        stop_busy_d[c] = 1'b1;
      end
      if (stop.done && stop.done_conn == ConnWidth'(c)) begin
        stop_busy_d[c] = 1'b0;
        if (!stop_need_q[c]) close_evt_d[c] = 1'b0;
        if (fin_state(state_q[c]) && !fin_known_q[c]) begin
          fin_known_d[c] = 1'b1;
          fin_seq_d[c]   = stop.done_nxt;
        end
      end
      if (resend_served && resend_served_conn == ConnWidth'(c)) begin
        if (resend_served_kind == ResendRetrans) retrans_need_d[c] = 1'b0;
        if (resend_served_kind == ResendProbe) probe_need_d[c] = 1'b0;
      end

      // ticks not yet counted by a visit
      owed_sum = {1'b0, owed_q[c]} + (OwedWidth + 1)'(view.tick);
      if (sweep_act.valid && sweep_act.conn == ConnWidth'(c)) begin
        owed_sum = owed_sum - (OwedWidth + 1)'(sweep_act.ticks_used);
      end
      owed_d[c] = owed_sum[OwedWidth] ? OwedMax : owed_sum[OwedWidth-1:0];

      // timer visit
      if (sweep_act.valid && sweep_act.conn == ConnWidth'(c)) begin
        timer_run_d[c] = sweep_act.timer_run;
        timer_count_d[c] = sweep_act.timer_count;
        rto_d[c] = sweep_act.rto;
        retries_d[c] = sweep_act.retries;
        if (sweep_act.retrans) retrans_need_d[c] = 1'b1;
        if (sweep_act.probe) probe_need_d[c] = 1'b1;
        if (sweep_act.fin_asked) fin_asked_d[c] = 1'b1;
        if (sweep_act.ctl_syn) begin
          ctl_need_d[c] = 1'b1;
          ctl_kind_d[c] = CtlSyn;
        end
        if (sweep_act.ctl_fin) begin
          ctl_need_d[c] = 1'b1;
          ctl_kind_d[c] = CtlFin;
        end
        if (sweep_act.rst) begin
          rst_need_d[c] = 1'b1;
          rst_kind_d[c] = sweep_act.rst_kind;
          rst_seq_d[c]  = sweep_act.rst_seq;
        end
        if (sweep_act.close) begin
          close  = 1'b1;
          reason = sweep_act.reason;
        end
      end

      // segment
      if (seg_apply && seg_act.conn == ConnWidth'(c)) begin
        if (seg_act.state_write) state_d[c] = seg_act.state;
        if (seg_act.una_write) una_d[c] = seg_act.ack;
        if (seg_act.window_write) begin
          wnd_d[c] = seg_act.window;
          wl1_d[c] = seg_act.seq;
          wl2_d[c] = seg_act.ack;
        end
        if (seg_act.mss_write) mss_d[c] = seg_act.mss;
        if (seg_act.dup_write) dup_d[c] = seg_act.dup_count;
        if (seg_act.recovery_write) begin
          in_recovery_d[c] = seg_act.in_recovery;
          recover_d[c] = seg_act.max;
        end
        if (seg_act.retrans) retrans_need_d[c] = 1'b1;
        if (seg_act.timer_restart) begin
          timer_run_d[c] = 1'b1;
          timer_count_d[c] = view.cfg[c].rto_init;
          rto_d[c] = view.cfg[c].rto_init;
          retries_d[c] = '0;
          owed_d[c] = '0;
        end
        if (seg_act.time_wait_start) begin
          timer_run_d[c] = 1'b1;
          timer_count_d[c] = view.cfg[c].time_wait;
          owed_d[c] = '0;
        end
        // a pending FIN or SYN carries the ACK already
        if (seg_act.ctl_ack && !ctl_need_d[c]) begin
          ctl_need_d[c] = 1'b1;
          ctl_kind_d[c] = CtlAck;
        end
        if (seg_act.rst_refused) begin
          rst_need_d[c] = 1'b1;
          rst_kind_d[c] = CtlRst;
          rst_seq_d[c]  = seg_act.ack;
        end
        if (seg_act.close) begin
          close  = 1'b1;
          reason = seg_act.reason;
        end
      end

      // send buffer error
      if (buf_error && resend.error_conn == ConnWidth'(c)) begin
        close = 1'b1;
        reason = CloseBufError;
        rst_need_d[c] = 1'b1;
        rst_kind_d[c] = state_q[c] == StSynSent ? CtlRst : CtlRstAck;
        rst_seq_d[c] = buf_rst_seq;
      end

      // command
      if (cmd.conn_id == ConnWidth'(c)) begin
        if (cmd_open) begin
          state_d[c] = StSynSent;
          una_d[c] = view.cfg[c].iss;
          wnd_d[c] = '0;
          mss_d[c] = MssWidth'(DefaultMss);
          wl1_d[c] = '0;
          wl2_d[c] = '0;
          dup_d[c] = '0;
          in_recovery_d[c] = 1'b0;
          recover_d[c] = '0;
          fin_known_d[c] = 1'b0;
          fin_asked_d[c] = 1'b0;
          fin_sent_d[c] = 1'b0;
          timer_run_d[c] = 1'b0;
          timer_count_d[c] = '0;
          rto_d[c] = view.cfg[c].rto_init;
          retries_d[c] = '0;
          owed_d[c] = '0;
          retrans_need_d[c] = 1'b0;
          probe_need_d[c] = 1'b0;
          ctl_need_d[c] = 1'b1;
          ctl_kind_d[c] = CtlSyn;
        end
        if (cmd_close && state_d[c] != StClosed) begin
          state_d[c] = state_d[c] == StCloseWait ? StLastAck : StFinWait1;
          stop_need_d[c] = 1'b1;
          stop_kind_d[c] = StopClose;
        end
        if (cmd_abort) begin
          close = 1'b1;
          reason = CloseHostAbort;
          rst_need_d[c] = 1'b1;
          rst_kind_d[c] = state_q[c] == StSynSent ? CtlRst : CtlRstAck;
          rst_seq_d[c] = cmd_rst_seq;
        end
      end

      // every move to CLOSED stops the message unit and reports the final NXT
      if (close) begin
        close_stop = cmd_abort && cmd.conn_id == ConnWidth'(c) ? StopAbort : StopClosed;
        state_d[c] = StClosed;
        timer_run_d[c] = 1'b0;
        retrans_need_d[c] = 1'b0;
        probe_need_d[c] = 1'b0;
        ctl_need_d[c] = 1'b0;
        stop_need_d[c] = 1'b1;
        stop_kind_d[c] = close_stop;
        close_evt_d[c] = 1'b1;
        close_reason_d[c] = reason;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {NumConns{StClosed}};
      una_q <= '0;
      wnd_q <= '0;
      mss_q <= '0;
      wl1_q <= '0;
      wl2_q <= '0;
      dup_q <= '0;
      in_recovery_q <= '0;
      recover_q <= '0;
      fin_seq_q <= '0;
      fin_known_q <= '0;
      fin_asked_q <= '0;
      fin_sent_q <= '0;
      timer_run_q <= '0;
      timer_count_q <= '0;
      rto_q <= '0;
      retries_q <= '0;
      owed_q <= '0;
      retrans_need_q <= '0;
      probe_need_q <= '0;
      ctl_need_q <= '0;
      ctl_kind_q <= {NumConns{CtlAck}};
      rst_need_q <= '0;
      rst_kind_q <= {NumConns{CtlRst}};
      rst_seq_q <= '0;
      stop_need_q <= '0;
      stop_kind_q <= {NumConns{StopClosed}};
      stop_busy_q <= '0;
      close_evt_q <= '0;
      close_reason_q <= {NumConns{CloseNormal}};
    end else begin
      state_q <= state_d;
      una_q <= una_d;
      wnd_q <= wnd_d;
      mss_q <= mss_d;
      wl1_q <= wl1_d;
      wl2_q <= wl2_d;
      dup_q <= dup_d;
      in_recovery_q <= in_recovery_d;
      recover_q <= recover_d;
      fin_seq_q <= fin_seq_d;
      fin_known_q <= fin_known_d;
      fin_asked_q <= fin_asked_d;
      fin_sent_q <= fin_sent_d;
      timer_run_q <= timer_run_d;
      timer_count_q <= timer_count_d;
      rto_q <= rto_d;
      retries_q <= retries_d;
      owed_q <= owed_d;
      retrans_need_q <= retrans_need_d;
      probe_need_q <= probe_need_d;
      ctl_need_q <= ctl_need_d;
      ctl_kind_q <= ctl_kind_d;
      rst_need_q <= rst_need_d;
      rst_kind_q <= rst_kind_d;
      rst_seq_q <= rst_seq_d;
      stop_need_q <= stop_need_d;
      stop_kind_q <= stop_kind_d;
      stop_busy_q <= stop_busy_d;
      close_evt_q <= close_evt_d;
      close_reason_q <= close_reason_d;
    end
  end

  // views
  assign view.una = una_q;
  assign view.snd_wnd = wnd_q;
  assign view.mss = mss_q;
  assign view.state = state_q;
  assign view.retries = retries_q;

  // the other units take OPEN and ESTABLISHED at the same edge as this unit
  assign view.open_valid = cmd_open;
  assign view.open_conn = cmd.conn_id;
  assign view.estab_valid = seg_apply && seg_act.estab;
  assign view.estab_conn = seg_act.conn;

endmodule
