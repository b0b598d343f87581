// cover points of the TCP test plan, reached by name in the design under test
module btw_tcp_tb_cover;
  import btw_tcp_pkg::*;

  logic clk;
  logic rst_n;

  assign clk   = tcp_tb.clk;
  assign rst_n = tcp_tb.ctl.rst_n;

  // message endings, as the message unit classifies its beats
  logic commit_end;
  logic hold_end;
  logic abort_end;
  logic decision;
  logic lone_abort;
  logic keep_error;
  logic held_error;
  logic last_beat;

  assign commit_end = tcp_tb.u_tcp.u_msg_in.commit_end;
  assign hold_end   = tcp_tb.u_tcp.u_msg_in.hold_end;
  assign abort_end  = tcp_tb.u_tcp.u_msg_in.abort_end;
  assign decision   = tcp_tb.u_tcp.u_msg_in.decision;
  assign lone_abort = tcp_tb.u_tcp.u_msg_in.lone;
  assign keep_error = tcp_tb.u_tcp.u_msg_in.keep_error;
  assign held_error = tcp_tb.u_tcp.u_msg_in.held_error;
  assign last_beat  = tcp_tb.u_tcp.s_msg_tlast;

  ending_commit :
  cover property (@(posedge clk) rst_n && commit_end);
  ending_hold :
  cover property (@(posedge clk) rst_n && hold_end);
  ending_abort :
  cover property (@(posedge clk) rst_n && abort_end);
  decision_commit :
  cover property (@(posedge clk) rst_n && decision && !tcp_tb.u_tcp.s_msg_tuser[0]);
  decision_abort :
  cover property (@(posedge clk) rst_n && decision && tcp_tb.u_tcp.s_msg_tuser[0]);
  lone_abort_beat :
  cover property (@(posedge clk) rst_n && lone_abort);
  grammar_short_beat :
  cover property (@(posedge clk) rst_n && keep_error && !last_beat);
  grammar_last_keep :
  cover property (@(posedge clk) rst_n && keep_error && last_beat);
  grammar_after_hold :
  cover property (@(posedge clk) rst_n && held_error);

  // message status
  logic sts_valid;
  btw_tcp_outcome_e outcome;

  assign sts_valid = tcp_tb.u_tcp.msg_sts_valid;
  assign outcome   = tcp_tb.u_tcp.msg_sts_outcome;

  outcome_commit :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgCommit);
  outcome_abort :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgAbort);
  outcome_rej_conn :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgRejConn);
  outcome_rej_length :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgRejLength);
  outcome_rej_grammar :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgRejGrammar);
  commit_512_bytes :
  cover property (@(posedge clk) rst_n && sts_valid && outcome == MsgCommit
      && tcp_tb.u_tcp.msg_sts_length == (MsgLenWidth + 1)'(MaxMsgBytes));

  // acceptance against buffer space and stops
  logic [NumConns-1:0] takes;
  logic [NumConns-1:0] space_ok;
  logic [NumConns-1:0] stop_hit;
  logic [ConnWidth-1:0] message_conn;

  assign takes = tcp_tb.u_tcp.view.takes;
  assign space_ok = tcp_tb.u_tcp.u_msg_in.space_ok;
  assign stop_hit = tcp_tb.u_tcp.u_msg_in.stop_hit;
  assign message_conn = tcp_tb.u_tcp.u_msg_in.cur_conn;

  buffer_full :
  cover property (@(posedge clk) rst_n && |(takes & ~space_ok));
  stop_on_ending_beat :
  cover property (@(posedge clk) rst_n && (commit_end || abort_end || decision)
      && stop_hit[message_conn]);
  stop_on_holding_beat :
  cover property (@(posedge clk) rst_n && hold_end && stop_hit[message_conn]);

  // fast path, stretch and SCH
  logic [NumSlots-1:0] slot_done;
  logic [NumSlots-1:0] slot_by_resend;
  logic [NumSlots-1:0] slot_grant;

  assign slot_done = tcp_tb.u_tcp.u_tx.u_slots.done_hit;
  assign slot_by_resend = tcp_tb.u_tcp.u_tx.u_slots.by_resend;
  assign slot_grant = tcp_tb.u_tcp.u_tx.u_slots.grant;

  fast_path_granted :
  cover property (@(posedge clk) rst_n && |(slot_done & ~slot_by_resend & slot_grant));
  fast_path_refused :
  cover property (@(posedge clk) rst_n && |(slot_done & ~slot_by_resend & ~slot_grant));

  // A frame is stretching once a beat at its end has been loaded while its
  // message was still undecided and no ending applied to that beat.
  logic frame_take;
  logic frame_load;
  logic frame_undecided;
  logic frame_at_end;
  logic frame_commit;
  logic frame_abort_end;
  logic frame_stretch_end;
  logic beat_last;
  logic beat_user;
  bit   stretching;

  assign frame_take = tcp_tb.u_tcp.u_tx.u_frame.take;
  assign frame_load = tcp_tb.u_tcp.u_tx.u_frame.load;
  assign frame_undecided = tcp_tb.u_tcp.u_tx.u_frame.cur_undecided;
  assign frame_at_end = tcp_tb.u_tcp.u_tx.u_frame.at_end;
  assign frame_commit = tcp_tb.u_tcp.u_tx.u_frame.commit_now;
  assign frame_abort_end = tcp_tb.u_tcp.u_tx.u_frame.abort_end;
  assign frame_stretch_end = tcp_tb.u_tcp.u_tx.u_frame.stretch_end;
  assign beat_last = tcp_tb.u_tcp.u_tx.u_frame.beat_last;
  assign beat_user = tcp_tb.u_tcp.u_tx.u_frame.beat_user;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1 || frame_take) stretching <= 1'b0;
    else if (frame_load && frame_undecided && frame_at_end && !beat_last) stretching <= 1'b1;
  end

  stretch_commit :
  cover property (@(posedge clk) rst_n && frame_load && stretching && frame_commit && beat_last
      && !beat_user);
  stretch_abort :
  cover property (@(posedge clk) rst_n && frame_load && stretching && frame_abort_end);
  stretch_max_frame :
  cover property (@(posedge clk) rst_n && frame_load && stretching && frame_stretch_end);
  undecided_at_last_beat :
  cover property (@(posedge clk) rst_n && frame_load && !stretching && frame_stretch_end);
  sch_back_abort :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.u_tx.abort_valid);
  sch_back_resend_drop :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.u_tx.drop_valid);

  // acknowledgements and windows met by a frame on the wire
  logic segment_valid;
  btw_tcp_seg_t segment;
  logic frame_done;

  assign segment_valid = tcp_tb.u_tcp.seg_link.valid;
  assign segment = tcp_tb.u_tcp.seg_link.seg;
  assign frame_done = tcp_tb.u_tcp.u_tx.frame_done;

  ack_at_frame_end :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegAck && frame_done);
  window_zero_in_frame :
  cover property (@(posedge clk) rst_n && segment_valid && segment.window == '0
      && tcp_tb.u_tcp.u_tx.u_frame.cur_valid && tcp_tb.u_tcp.u_tx.u_frame.cur_data);

  // resends
  logic resend_take;
  btw_tcp_resend_e resend_kind;

  assign resend_take = tcp_tb.u_tcp.resend.valid && tcp_tb.u_tcp.resend.ready;
  assign resend_kind = tcp_tb.u_tcp.resend.kind;

  resend_new_data :
  cover property (@(posedge clk) rst_n && resend_take && resend_kind == ResendNew);
  resend_retransmission :
  cover property (@(posedge clk) rst_n && resend_take && resend_kind == ResendRetrans);
  resend_probe :
  cover property (@(posedge clk) rst_n && resend_take && resend_kind == ResendProbe);

  // connection unit: duplicate ACKs and timers
  logic segment_apply;
  logic sweep_valid;

  assign segment_apply = tcp_tb.u_tcp.u_conn.seg_apply;
  assign sweep_valid = tcp_tb.u_tcp.u_conn.sweep_act.valid;

  fast_retransmit :
  cover property (@(posedge clk) rst_n && segment_apply && tcp_tb.u_tcp.u_conn.seg_act.retrans
      && tcp_tb.u_tcp.u_conn.seg_act.in_recovery);
  recovery_resend :
  cover property (@(posedge clk) rst_n && segment_apply && tcp_tb.u_tcp.u_conn.seg_act.retrans
      && !tcp_tb.u_tcp.u_conn.seg_act.recovery_write);
  timeout_retransmit :
  cover property (@(posedge clk) rst_n && sweep_valid && tcp_tb.u_tcp.u_conn.sweep_act.retrans);
  timeout_syn :
  cover property (@(posedge clk) rst_n && sweep_valid && tcp_tb.u_tcp.u_conn.sweep_act.ctl_syn);
  zero_window_probe :
  cover property (@(posedge clk) rst_n && sweep_valid && tcp_tb.u_tcp.u_conn.sweep_act.probe);

  // events and close reasons
  logic event_valid;
  btw_tcp_event_t event_data;

  assign event_valid = tcp_tb.u_tcp.evt.valid;
  assign event_data = tcp_tb.u_tcp.evt.event_data;

  event_established :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtEstablished);
  event_peer_fin :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtPeerFin);
  event_syn_refused :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtSynRefused);
  close_normal :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtClosed
      && event_data.reason == CloseNormal);
  close_rst_in :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtClosed
      && event_data.reason == CloseRstIn);
  close_retry_limit :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtClosed
      && event_data.reason == CloseRetryLimit);
  close_buf_error :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtClosed
      && event_data.reason == CloseBufError);
  close_host_abort :
  cover property (@(posedge clk) rst_n && event_valid && event_data.code == EvtClosed
      && event_data.reason == CloseHostAbort);

  // host port
  logic config_write;

  assign config_write = tcp_tb.u_tcp.u_ctrl.u_regs.write
      && tcp_tb.u_tcp.u_ctrl.u_regs.write_addr >= RegConnBase
      && tcp_tb.u_tcp.u_ctrl.u_regs.write_addr[6:0] <= ConnRetry;

  config_refused :
  cover property (@(posedge clk) rst_n && config_write && !tcp_tb.u_tcp.u_ctrl.u_regs.conn_closed);
  command_refused :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.cmd_link.valid && !tcp_tb.u_tcp.cmd_link.accept);
  event_queue_overflow :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.u_ctrl.evq_lost);

  // received segments by kind
  segment_syn_ack :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegSynAck);
  segment_ack :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegAck);
  segment_in_order :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegInOrder);
  segment_out_of_order :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegOutOfOrder);
  segment_rst :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegRst);
  segment_bad_ack :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegBadAck);
  segment_other :
  cover property (@(posedge clk) rst_n && segment_valid && segment.kind == SegOther);

  // an in-order segment that starts below RCV.NXT
  overlap_trimmed :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.u_rx.u_seq.take
      && tcp_tb.u_tcp.u_rx.u_seq.kind == SegInOrder && tcp_tb.u_tcp.u_rx.u_seq.has_data
      && tcp_tb.u_tcp.u_rx.u_seq.gap != '0);

  // receive drops, as counted
  btw_tcp_count_t count_rx;

  assign count_rx = tcp_tb.u_tcp.count_rx;

  rx_drop_mac :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_mac);
  rx_drop_ip :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_ip);
  rx_drop_tcp :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_tcp);
  rx_drop_match :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_match);
  rx_drop_fifo :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_fifo);
  rx_drop_seq :
  cover property (@(posedge clk) rst_n && count_rx.rx_drop_seq);

  // discard beats on m_rx
  logic m_rx_take;
  logic reset_discard;

  assign m_rx_take = tcp_tb.u_tcp.m_rx_tvalid && tcp_tb.u_tcp.m_rx_tready;
  assign reset_discard = tcp_tb.u_tcp.u_rx.u_fifo.discard;

  rx_discard_after_reset :
  cover property (@(posedge clk) rst_n && m_rx_take && reset_discard);
  rx_discard_verdict :
  cover property (@(posedge clk) rst_n && m_rx_take && !reset_discard && tcp_tb.u_tcp.m_rx_tlast
      && tcp_tb.u_tcp.m_rx_tuser);

  // send buffer words met by resend reads
  buf_corrected :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.count_sndbuf.buf_corr);
  buf_uncorrectable :
  cover property (@(posedge clk) rst_n && tcp_tb.u_tcp.count_sndbuf.buf_uncorr);
endmodule
