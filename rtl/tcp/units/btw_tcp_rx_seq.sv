module btw_tcp_rx_seq
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  btw_tcp_rx_head_t                                head,
    input  btw_tcp_rx_mark_t                                mark,
    input  logic                                            mss_found,
    input  logic              [ MssWidth-1:0]               mss,
    input  btw_tcp_conn_cfg_t [ NumConns-1:0]               cfg,
    input  logic                                            open_valid,
    input  logic              [ConnWidth-1:0]               open_conn,
    output logic              [ NumConns-1:0][SeqWidth-1:0] rcv_nxt,
    output logic              [ NumConns-1:0][         3:0] ack_req,
    output logic                                            seg_valid,
    output btw_tcp_seg_t                                    seg,
    output btw_tcp_rx_plan_t                                plan,
    output logic                                            verdict_good,
    output btw_tcp_count_t                                  count
);

  localparam int SegLenWidth = $bits(seg.length);
  localparam logic [SegLenWidth-1:0] SegLenMax = '1;

  // the matched connection's numbers
  logic [LenWidth-1:0] gap;
  logic                gap_small;
  logic [SeqWidth-1:0] iss;

  always_comb begin
    gap       = '0;
    gap_small = 1'b0;
    iss       = '0;
    for (int c = 0; c < NumConns; c++) begin
      if (head.conn_oh[c]) begin
        gap       = gap | head.gap[c];
        gap_small = gap_small | head.gap_small[c];
        iss       = iss | cfg[c].iss;
      end
    end
  end

  // sequence checks
  logic fin;
  logic syn;
  logic rst;
  logic ack;
  logic has_data;
  logic seq_equal;
  logic in_order;
  logic fits;
  logic ack_first;
  logic syn_sent;
  logic takes_data;

  always_comb begin
    fin = head.flags[FlagFin];
    syn = head.flags[FlagSyn];
    rst = head.flags[FlagRst];
    ack = head.flags[FlagAck];
    has_data = head.length != '0;
    seq_equal = gap_small && gap == '0;
    in_order = has_data ? gap_small && gap < head.length : seq_equal;
    fits = $signed({2'b00, gap}) >= head.fit_floor;
    ack_first = head.ack_before == iss;
    syn_sent = head.state == StSynSent;
    takes_data = head.state == StEstablished || head.state == StFinWait1
        || head.state == StFinWait2;
  end

  // classification, exactly one outcome per matched segment
  btw_tcp_seg_kind_e kind;
  logic              summary;
  logic              seq_drop;
  logic              fifo_drop;
  logic              want_ack;
  logic              set_rcv;
  logic              deliver;

  always_comb begin
    kind      = SegOther;
    summary   = 1'b1;
    seq_drop  = 1'b0;
    fifo_drop = 1'b0;
    want_ack  = 1'b0;
    set_rcv   = 1'b0;
    deliver   = 1'b0;
    if (syn_sent) begin
      if (rst) begin
        if (ack && ack_first) kind = SegRst;
        else begin
          summary  = 1'b0;
          seq_drop = 1'b1;
        end
      end else if (ack && !ack_first) begin
        kind = SegBadAck;
      end else if (syn && ack) begin
        kind     = SegSynAck;
        want_ack = 1'b1;
        set_rcv  = 1'b1;
      end
    end else if (rst) begin
      if (seq_equal) kind = SegRst;
      else begin
        summary  = 1'b0;
        seq_drop = 1'b1;
      end
    end else if (syn || !ack) begin
      kind = SegOther;
    end else if (!has_data && !fin) begin
      kind = SegAck;
    end else if (takes_data && in_order) begin
      if (has_data && !fits) begin
        summary   = 1'b0;
        fifo_drop = 1'b1;
      end else begin
        kind     = SegInOrder;
        want_ack = 1'b1;
        set_rcv  = 1'b1;
        deliver  = has_data;
      end
    end else begin
      kind     = SegOutOfOrder;
      want_ack = 1'b1;
      seq_drop = 1'b1;
    end
  end

  // new RCV.NXT: past the SYN, or past the payload and an in-order FIN
  logic [SeqWidth-1:0] rcv_next;

  assign rcv_next = head.seq + (syn_sent ? SeqWidth'(1) : SeqWidth'(head.length) + SeqWidth'(fin));

  // delivery plan, taken at the decision beat; a header fault known by then delivers nothing
  logic [LenWidth:0] pay_from;
  logic [2:0] shift;
  btw_tcp_rx_plan_t plan_next;

  // the final output beat is the one that holds the last payload byte
  always_comb begin
    pay_from = (LenWidth + 1)'(head.pay_start) + (LenWidth + 1)'(gap);
    shift = pay_from[2:0];
    plan_next.deliver = deliver && mark.clean && head.matched;
    plan_next.conn = head.conn;
    plan_next.open_beat = BeatWidth'(pay_from[LenWidth:3]);
    plan_next.final_beat = BeatWidth'((head.pay_end + (LenWidth + 1)'(3'd7 - shift)) >> 3);
    plan_next.shift = shift;
    plan_next.final_bytes = head.pay_end[2:0] - 3'd1 - shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) plan.deliver <= 1'b0;
    else if (mark.start) plan.deliver <= 1'b0;
    else if (mark.decide) plan.deliver <= plan_next.deliver;
    if (mark.decide) begin
      plan.conn        <= plan_next.conn;
      plan.open_beat   <= plan_next.open_beat;
      plan.final_beat  <= plan_next.final_beat;
      plan.shift       <= plan_next.shift;
      plan.final_bytes <= plan_next.final_bytes;
    end
  end

  // verdict, by the first failing row
  logic good;
  logic take;

  assign good = mark.verdict && !mark.mac_bad && !mark.ip_bad && !mark.tcp_bad && head.matched;
  assign take = good && summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count        <= '0;
      seg_valid    <= 1'b0;
      verdict_good <= 1'b0;
    end else begin
      count <= '0;
      count.rx_drop_mac <= mark.verdict && mark.mac_bad;
      count.rx_drop_ip <= mark.verdict && !mark.mac_bad && mark.ip_bad;
      count.rx_drop_tcp <= mark.verdict && !mark.mac_bad && !mark.ip_bad && mark.tcp_bad;
      count.rx_drop_match <= mark.verdict && !mark.mac_bad && !mark.ip_bad && !mark.tcp_bad
          && !head.matched;
      count.rx_frames <= good;
      count.rx_drop_seq <= good && seq_drop;
      count.rx_drop_fifo <= good && fifo_drop;
      seg_valid <= take;
      if (mark.verdict) verdict_good <= good;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      seg.kind <= kind;
      seg.conn <= head.conn;
      seg.flags <= head.flags;
      seg.seq <= head.seq;
      seg.ack <= head.ack;
      seg.window <= head.window;
      seg.length <= head.length > LenWidth'(SegLenMax) ? SegLenMax : SegLenWidth'(head.length);
      seg.fin_accepted <= kind == SegInOrder && fin;
      seg.mss_present <= mss_found && syn;
      seg.mss <= mss;
    end
  end

  // receive state; an OPEN clears it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcv_nxt <= '0;
      ack_req <= '0;
    end else begin
      for (int c = 0; c < NumConns; c++) begin
        if (open_valid && open_conn == ConnWidth'(c)) rcv_nxt[c] <= '0;
        else if (take && set_rcv && head.conn_oh[c]) rcv_nxt[c] <= rcv_next;
        if (take && want_ack && head.conn_oh[c]) ack_req[c] <= ack_req[c] + 1'b1;
      end
    end
  end

endmodule
