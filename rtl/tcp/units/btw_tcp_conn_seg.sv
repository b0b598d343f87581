module btw_tcp_conn_seg
  import btw_tcp_pkg::*;
  import btw_tcp_conn_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               seg_valid,
    // the payload length and some flags are the receive unit's business
    // verilator lint_off UNUSEDSIGNAL
    input  btw_tcp_seg_t                                       seg_in,
    // verilator lint_on UNUSEDSIGNAL
    input  btw_tcp_state_e   [NumConns-1:0]                    state,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] una,
    input  logic             [NumConns-1:0][  WindowWidth-1:0] wnd,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] wl1,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] wl2,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] recover,
    input  logic             [NumConns-1:0][DupCountWidth-1:0] dup_count,
    input  logic             [NumConns-1:0]                    in_recovery,
    input  logic             [NumConns-1:0]                    fin_sent,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] max,
    input  logic             [NumConns-1:0][     SeqWidth-1:0] rcv_nxt,
    output btw_tcp_seg_act_t                                   act
);

  btw_tcp_seg_eval_t eval_d;
  btw_tcp_seg_eval_t eval_q;
  btw_tcp_state_e now_state;
  logic [DupCountWidth-1:0] now_dup;
  logic fin_acked;
  logic fin_in;
  logic ack_usable;

  // compare against the connection's send state
  always_comb begin
    logic [ConnWidth-1:0] c;
    logic [ SeqWidth-1:0] above_max;

    c = seg_in.conn;
    above_max = seg_in.ack - max[c];

    eval_d = '0;
    eval_d.valid = seg_valid;
    eval_d.conn = c;
    eval_d.kind = seg_in.kind;
    eval_d.syn = seg_in.flags[FlagSyn];
    eval_d.ack_flag = seg_in.flags[FlagAck];
    eval_d.fin_accepted = seg_in.fin_accepted;
    eval_d.seq = seg_in.seq;
    eval_d.ack = seg_in.ack;
    eval_d.window = seg_in.window;
    eval_d.mss = seg_in.mss_present ? seg_in.mss : MssWidth'(DefaultMss);
    eval_d.max = max[c];
    eval_d.ack_above_una = seq_lt(una[c], seg_in.ack);
    eval_d.ack_at_una = seg_in.ack == una[c];
    eval_d.ack_of_fin = fin_sent[c] && above_max == SeqWidth'(1);
    eval_d.ack_beyond_sent = seq_lt(max[c], seg_in.ack) && !eval_d.ack_of_fin;
    eval_d.window_newer = seq_lt(wl1[c], seg_in.seq) ||
        (wl1[c] == seg_in.seq && seq_le(wl2[c], seg_in.ack));
    eval_d.window_same = seg_in.window == wnd[c];
    eval_d.data_unacked = seq_lt(una[c], max[c]);
    eval_d.recovery_reached = seq_le(recover[c], seg_in.ack);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) eval_q <= '0;
    else eval_q <= eval_d;
  end

  // apply, against the state as it is now
  assign now_state = state[eval_q.conn];
  assign now_dup = dup_count[eval_q.conn];
  assign ack_usable = eval_q.ack_flag && !eval_q.ack_beyond_sent;
  assign fin_acked = ack_usable && eval_q.ack_of_fin;
  assign fin_in = eval_q.kind == SegInOrder && eval_q.fin_accepted;

  always_comb begin
    act = '0;
    act.valid = eval_q.valid && now_state != StClosed;
    act.conn = eval_q.conn;
    act.state = now_state;
    act.seq = eval_q.seq;
    act.ack = eval_q.ack;
    act.window = eval_q.window;
    act.mss = eval_q.mss;
    act.max = eval_q.max;
    act.evt.conn = eval_q.conn;
    act.evt.value = rcv_nxt[eval_q.conn];

    if (now_state == StSynSent) begin
      case (eval_q.kind)
        SegSynAck: begin
          act.state_write = 1'b1;
          act.state = StEstablished;
          act.una_write = 1'b1;
          act.window_write = 1'b1;
          act.mss_write = 1'b1;
          act.dup_write = 1'b1;
          act.recovery_write = 1'b1;
          act.timer_restart = 1'b1;
          act.estab = 1'b1;
          act.evt_valid = 1'b1;
          act.evt.code = EvtEstablished;
        end
        SegBadAck: begin
          act.rst_refused = 1'b1;
          act.evt_valid = 1'b1;
          act.evt.code = EvtSynRefused;
          act.evt.value = eval_q.ack;
        end
        SegRst: begin
          act.close  = 1'b1;
          act.reason = CloseRstIn;
        end
        default: ;
      endcase
    end else if (synchronized(now_state)) begin
      case (eval_q.kind)
        SegRst: begin
          act.close  = 1'b1;
          act.reason = CloseRstIn;
        end
        SegOther: act.ctl_ack = eval_q.syn;
        SegAck, SegInOrder, SegOutOfOrder: begin
          // an ACK for bytes never sent is answered and otherwise ignored
          if (eval_q.ack_flag && eval_q.ack_beyond_sent) act.ctl_ack = 1'b1;

          // UNA and recovery
          if (ack_usable && eval_q.ack_above_una) begin
            act.una_write = 1'b1;
            act.dup_write = 1'b1;
            act.timer_restart = 1'b1;
            if (in_recovery[eval_q.conn]) begin
              if (eval_q.recovery_reached) act.recovery_write = 1'b1;
              else act.retrans = 1'b1;
            end
          end else if (ack_usable && eval_q.ack_at_una && eval_q.kind == SegAck &&
                       eval_q.window_same && eval_q.data_unacked) begin
            act.dup_write = 1'b1;
            act.dup_count = now_dup == '1 ? now_dup : now_dup + 1'b1;
            if (now_dup == DupCountWidth'(DupAckThreshold - 1)) begin
              act.retrans = 1'b1;
              act.recovery_write = 1'b1;
              act.in_recovery = 1'b1;
            end
          end

          // window, by the sequence and acknowledgement of its last update
          if (ack_usable && (eval_q.ack_above_una || eval_q.ack_at_una) && eval_q.window_newer) begin
            act.window_write = 1'b1;
          end

          // FIN in and FIN acknowledged
          case (now_state)
            StEstablished: begin
              if (fin_in) begin
                act.state_write = 1'b1;
                act.state = StCloseWait;
                act.evt_valid = 1'b1;
                act.evt.code = EvtPeerFin;
              end
            end
            StFinWait1: begin
              if (fin_in && fin_acked) begin
                act.state_write = 1'b1;
                act.state = StTimeWait;
                act.time_wait_start = 1'b1;
              end else if (fin_acked) begin
                act.state_write = 1'b1;
                act.state = StFinWait2;
              end else if (fin_in) begin
                act.state_write = 1'b1;
                act.state = StClosing;
              end
            end
            StFinWait2: begin
              if (fin_in) begin
                act.state_write = 1'b1;
                act.state = StTimeWait;
                act.time_wait_start = 1'b1;
              end
            end
            StClosing: begin
              if (fin_acked) begin
                act.state_write = 1'b1;
                act.state = StTimeWait;
                act.time_wait_start = 1'b1;
              end
            end
            StLastAck: begin
              if (fin_acked) begin
                act.close  = 1'b1;
                act.reason = CloseNormal;
              end
            end
            default: ;
          endcase
        end
        default:  ;
      endcase
    end
  end

endmodule
