module btw_tcp_conn_chk
  import btw_tcp_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            cmd_valid,
    input btw_tcp_cmd_e                                    cmd_cmd,
    input logic            [  ConnWidth-1:0]               cmd_conn,
    input logic                                            cmd_accept,
    input btw_tcp_state_e  [   NumConns-1:0]               state,
    input logic            [   NumConns-1:0][SeqWidth-1:0] una,
    input logic            [   NumConns-1:0][SeqWidth-1:0] max,
    input logic            [   NumConns-1:0][SeqWidth-1:0] sch,
    input logic            [   NumConns-1:0][SeqWidth-1:0] nxt,
    input logic            [   NumConns-1:0]               fin_sent,
    input logic                                            resend_valid,
    input logic                                            resend_ready,
    input btw_tcp_resend_e                                 resend_kind,
    input logic            [  ConnWidth-1:0]               resend_conn,
    input logic            [   SeqWidth-1:0]               resend_seq,
    input logic            [MsgLenWidth-1:0]               resend_length,
    input logic                                            ctl_valid,
    input logic                                            ctl_ready,
    input btw_tcp_ctl_e                                    ctl_kind,
    input logic            [  ConnWidth-1:0]               ctl_conn,
    input logic            [   SeqWidth-1:0]               ctl_seq,
    input logic                                            stop_valid,
    input logic                                            stop_ready,
    input btw_tcp_stop_e                                   stop_kind,
    input logic            [  ConnWidth-1:0]               stop_conn,
    input logic                                            evt_lost
);

  btw_tcp_state_e cmd_state;

  assign cmd_state = state[cmd_conn];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // commands
  a_accept_needs_valid :
  assert property (cmd_accept |-> cmd_valid);

  a_open_when_closed :
  assert property (cmd_accept && cmd_cmd == CmdOpen |-> cmd_state == StClosed);

  a_close_when_open :
  assert property (cmd_accept && cmd_cmd == CmdClose |->
      cmd_state == StEstablished || cmd_state == StCloseWait);

  a_abort_when_not_closed :
  assert property (cmd_accept && cmd_cmd == CmdAbort |-> cmd_state != StClosed);

  a_no_command_none :
  assert property (!(cmd_accept && cmd_cmd == CmdNone));

  // send state of every open connection
  for (genvar c = 0; c < NumConns; c++) begin : g_conn
    a_state_legal :
    assert property (state[c] <= StLastAck)
    else $error("connection %0d in state %0d", c, state[c]);

    a_una_max :
    assert property (state[c] != StClosed |-> seq_le(
        una[c], max[c]
    ) || (fin_sent[c] && una[c] == max[c] + 1'b1))
    else $error("connection %0d UNA %h beyond MAX %h", c, una[c], max[c]);

    a_max_sch :
    assert property (state[c] != StClosed |-> seq_le(max[c], sch[c]))
    else $error("connection %0d MAX %h beyond SCH %h", c, max[c], sch[c]);

    a_max_nxt :
    assert property (state[c] != StClosed |-> seq_le(max[c], nxt[c]))
    else $error("connection %0d MAX %h beyond NXT %h", c, max[c], nxt[c]);
  end

  // resend requests: one outstanding, held until taken, then dropped for a cycle
  a_resend_stable :
  assert property (resend_valid && !resend_ready |=> resend_valid && $stable(
      {resend_kind, resend_conn, resend_seq, resend_length}
  ));

  a_resend_gap :
  assert property (resend_valid && resend_ready |=> !resend_valid);

  a_resend_length :
  assert property (resend_valid |->
      resend_length != '0 && resend_length <= MsgLenWidth'(MaxMsgBytes));

  a_resend_kind :
  assert property (resend_valid |-> resend_kind inside {ResendNew, ResendRetrans, ResendProbe});

  a_probe_length :
  assert property (resend_valid && resend_kind == ResendProbe |-> resend_length == 1);

  // control frames and stop requests
  a_ctl_stable :
  assert property (ctl_valid && !ctl_ready |=> ctl_valid && $stable({ctl_kind, ctl_conn, ctl_seq}));

  a_ctl_kind :
  assert property (ctl_valid |-> ctl_kind inside {CtlSyn, CtlFin, CtlRst, CtlRstAck, CtlAck});

  a_stop_stable :
  assert property (stop_valid && !stop_ready |=> stop_valid && $stable({stop_kind, stop_conn}));

  a_stop_kind :
  assert property (stop_valid |-> stop_kind inside {StopClose, StopAbort, StopClosed});

  // segment events wait in a queue that never fills
  a_no_event_lost :
  assert property (!evt_lost);

endmodule
