module btw_tcp_conn_resend
  import btw_tcp_pkg::*;
  import btw_tcp_conn_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  btw_tcp_state_e        [ NumConns-1:0]                  state,
    input  logic                  [ NumConns-1:0][   SeqWidth-1:0] una,
    input  logic                  [ NumConns-1:0][WindowWidth-1:0] wnd,
    input  logic                  [ NumConns-1:0][   MssWidth-1:0] mss,
    input  logic                  [ NumConns-1:0][   SeqWidth-1:0] max,
    input  logic                  [ NumConns-1:0][   SeqWidth-1:0] sch,
    input  logic                  [ NumConns-1:0][   SeqWidth-1:0] nxt,
    input  logic                  [ NumConns-1:0]                  msg_pending,
    input  logic                                                   open_valid,
    input  logic                  [ConnWidth-1:0]                  open_conn,
    input  logic                  [ SeqWidth-1:0]                  open_nxt,
    input  logic                  [ NumConns-1:0]                  retrans_need,
    input  logic                  [ NumConns-1:0]                  probe_need,
    input  logic                                                   inject,
    input  logic                  [ConnWidth-1:0]                  inject_conn,
    output logic                                                   served,
    output logic                  [ConnWidth-1:0]                  served_conn,
    output btw_tcp_resend_e                                        served_kind,
           btw_tcp_resend_if.conn                                  resend
);

  localparam int CooldownCycles = 3;
  localparam int SettleCycles = 5;
  localparam int SettleWidth = $clog2(SettleCycles);
  localparam logic [MsgLenWidth-1:0] SegmentLimit = MsgLenWidth'(MaxMsgBytes);

  // per-connection settled NXT, window end and deferred data
  logic [SettleWidth-1:0] settle_count;
  logic [NumConns-1:0][SeqWidth-1:0] nxt_sample;
  logic [NumConns-1:0][SeqWidth-1:0] nxt_settled;
  logic [NumConns-1:0][SeqWidth-1:0] window_end;
  logic [NumConns-1:0] new_ready;

  // pick
  logic busy;
  logic [1:0] cooldown;
  logic pick_found;
  logic [ConnWidth-1:0] pick_conn;
  logic pick_take;
  logic pick_valid;
  logic [ConnWidth-1:0] pick_q_conn;
  btw_tcp_resend_e pick_kind;

  // differences
  logic diff_valid;
  logic [ConnWidth-1:0] diff_conn;
  btw_tcp_resend_e diff_kind;
  logic [SeqWidth-1:0] diff_seq;
  logic [MsgLenWidth-1:0] diff_sent;
  logic [MsgLenWidth-1:0] diff_deferred;
  logic [MsgLenWidth-1:0] diff_window;
  logic [MsgLenWidth-1:0] diff_limit;

  // request
  logic [MsgLenWidth-1:0] length;
  logic guard_ok;
  logic load;
  logic out_valid;
  btw_tcp_resend_e out_kind;
  logic [ConnWidth-1:0] out_conn;
  logic [SeqWidth-1:0] out_seq;
  logic [MsgLenWidth-1:0] out_length;

  // distance clamped to one segment, zero when b is not below a
  function automatic logic [MsgLenWidth-1:0] span(input logic [SeqWidth-1:0] a,
                                                  input logic [SeqWidth-1:0] b);
    logic [SeqWidth-1:0] diff;
    diff = a - b;
    if (diff[SeqWidth-1]) return '0;
    if (diff[SeqWidth-2:MsgLenWidth-1] != '0) return SegmentLimit;
    return diff[MsgLenWidth-1:0];
  endfunction

  function automatic logic [MsgLenWidth-1:0] min_length(input logic [MsgLenWidth-1:0] a,
                                                        input logic [MsgLenWidth-1:0] b);
    return a < b ? a : b;
  endfunction

  // The message unit can still be writing the last word below NXT 5 cycles
  // after NXT moves. NXT is sampled every 5 cycles and a sample is used only
  // once the next one is taken, so new data and probes are read from an NXT
  // at least 6 cycles old. Sampling, unlike waiting for NXT to stand still,
  // keeps deferred data moving under back-to-back commits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
      nxt_sample   <= '0;
      nxt_settled  <= '0;
    end else begin
      if (settle_count == SettleWidth'(SettleCycles - 1)) begin
        settle_count <= '0;
        nxt_sample   <= nxt;
        nxt_settled  <= nxt_sample;
      end else begin
        settle_count <= settle_count + 1'b1;
      end

      // a reopened connection starts from its new NXT
      if (open_valid) begin
        nxt_sample[open_conn]  <= open_nxt;
        nxt_settled[open_conn] <= open_nxt;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_end <= '0;
      new_ready  <= '0;
    end else begin
      for (int c = 0; c < NumConns; c++) begin
        window_end[c] <= una[c] + SeqWidth'(wnd[c]);
        new_ready[c] <= synchronized(
            state[c]
        ) && !msg_pending[c] && seq_lt(
            sch[c], nxt_settled[c]
        ) && seq_lt(
            sch[c], window_end[c]
        );
      end
    end
  end

  // one request at a time; a fast retransmit from the segment path goes ahead of the pick
  assign busy = pick_valid || diff_valid || out_valid || cooldown != '0;

  btw_tcp_conn_rr #(
      .Width(NumConns)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(retrans_need | probe_need | new_ready),
      .advance(pick_take),
      .found  (pick_found),
      .grant  (pick_conn)
  );

  assign pick_take = !busy && !inject;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid  <= 1'b0;
      pick_q_conn <= '0;
      pick_kind   <= ResendRetrans;
    end else begin
      pick_valid <= !busy && (inject || pick_found);
      if (inject) begin
        pick_q_conn <= inject_conn;
        pick_kind   <= ResendRetrans;
      end else begin
        pick_q_conn <= pick_conn;
        pick_kind <= retrans_need[pick_conn] ? ResendRetrans :
            probe_need[pick_conn] ? ResendProbe : ResendNew;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
      diff_conn <= '0;
      diff_kind <= ResendRetrans;
      diff_seq <= '0;
      diff_sent <= '0;
      diff_deferred <= '0;
      diff_window <= '0;
      diff_limit <= '0;
    end else begin
      diff_valid <= pick_valid;
      diff_conn <= pick_q_conn;
      diff_kind <= pick_kind;
      diff_seq <= pick_kind == ResendRetrans ? una[pick_q_conn] : sch[pick_q_conn];
      diff_sent <= span(max[pick_q_conn], una[pick_q_conn]);
      diff_deferred <= span(nxt_settled[pick_q_conn], sch[pick_q_conn]);
      diff_window <= span(window_end[pick_q_conn], sch[pick_q_conn]);
      diff_limit <= mss[pick_q_conn] > MssWidth'(MaxMsgBytes) ? SegmentLimit :
          mss[pick_q_conn][MsgLenWidth-1:0];
    end
  end

  // SCH must not have moved since it was read, and no message may be on its way to the fast path
  always_comb begin
    case (diff_kind)
      ResendRetrans: length = min_length(diff_sent, diff_limit);
      ResendProbe: length = diff_deferred != '0 && diff_limit != '0 ? MsgLenWidth'(1) : '0;
      default: length = min_length(min_length(diff_deferred, diff_window), diff_limit);
    endcase
    guard_ok = synchronized(state[diff_conn]) &&
        (diff_kind == ResendRetrans || (!msg_pending[diff_conn] && sch[diff_conn] == diff_seq));
  end

  assign load = diff_valid && length != '0 && guard_ok;
  assign served = diff_valid && diff_kind != ResendNew;
  assign served_conn = diff_conn;
  assign served_kind = diff_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_kind <= ResendNew;
      out_conn <= '0;
      out_seq <= '0;
      out_length <= '0;
      cooldown <= '0;
    end else begin
      if (load) begin
        out_valid <= 1'b1;
        out_kind <= diff_kind;
        out_conn <= diff_conn;
        out_seq <= diff_seq;
        out_length <= length;
      end else if (out_valid && resend.ready) begin
        out_valid <= 1'b0;
      end

      // SCH moves at the handshake; wait until the deferred flags have seen it
      if (out_valid && resend.ready) cooldown <= 2'(CooldownCycles);
      else if (cooldown != '0) cooldown <= cooldown - 1'b1;
    end
  end

  assign resend.valid = out_valid;
  assign resend.kind = out_kind;
  assign resend.conn_id = out_conn;
  assign resend.seq = out_seq;
  assign resend.length = out_length;

endmodule
