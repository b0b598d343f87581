module btw_tcp_rx_parse
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic              [       DataWidth-1:0]               mac_rx_tdata,
    input  logic              [       KeepWidth-1:0]               mac_rx_tkeep,
    input  logic                                                   mac_rx_tvalid,
    output logic                                                   mac_rx_tready,
    input  logic                                                   mac_rx_tlast,
    input  logic                                                   mac_rx_tuser,
    input  btw_tcp_conn_cfg_t [        NumConns-1:0]               cfg,
    input  btw_tcp_state_e    [        NumConns-1:0]               state,
    input  logic              [        NumConns-1:0][SeqWidth-1:0] rcv_nxt,
    input  logic              [RxFifoCountWidth-1:0]               fifo_free,
    output btw_tcp_rx_beat_t                                       beat,
    output btw_tcp_rx_head_t                                       head,
    output btw_tcp_rx_mark_t                                       mark,
    output logic                                                   mss_found,
    output logic              [        MssWidth-1:0]               mss
);

  localparam logic [BeatWidth-1:0] BeatMax = '1;
  localparam int AccWidth = 19;
  localparam int IpAccWidth = 20;

  // last byte of each field in an untagged frame; a tag moves every one after the EtherType by four
  localparam int TypeEnd = 13;
  localparam int VersionEnd = 14;
  localparam int TotalLenEnd = 17;
  localparam int FragmentEnd = 21;
  localparam int ProtocolEnd = 23;
  localparam int SrcAddrEnd = 29;
  localparam int DstAddrEnd = 33;
  localparam int SrcPortEnd = 35;
  localparam int DstPortEnd = 37;
  localparam int SeqEnd = 41;
  localparam int AckEnd = 45;
  localparam int OffsetEnd = 46;
  localparam int FlagsEnd = 47;
  localparam int WindowEnd = 49;

  localparam int IpStart = EthHeaderBytes;
  localparam int PayStartBase = EthHeaderBytes + IpHeaderBytes;
  localparam logic [7:0] VersionIhl = 8'h45;
  localparam logic [15:0] MinTotalLen = 16'(IpHeaderBytes + TcpHeaderBytes);
  // protocol 6 plus the ones' complement of the IPv4 header length, so that the total length
  // word stands for the TCP length in the pseudo-header
  localparam logic [16:0] PseudoConst = 17'h0fff1;
  localparam logic [3:0] MinOffset = 4'd5;
  localparam logic [BeatWidth-1:0] SumFirstBeat = 3;
  localparam logic [BeatWidth-1:0] IpCheckBeat = 5;

  function automatic logic [63:0] ending_at(input logic [15:0][7:0] pair, input int lane);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = pair[8+lane-b];
    return value;
  endfunction

  function automatic logic field_here(input int pos, input logic tag,
                                      input logic [BeatWidth-1:0] index);
    return index == BeatWidth'((pos + (tag ? TagBytes : 0)) >> 3);
  endfunction

  function automatic logic [63:0] field_value(input int pos, input logic tag,
                                              input logic [15:0][7:0] pair);
    return tag ? ending_at(pair, (pos + TagBytes) & 7) : ending_at(pair, pos & 7);
  endfunction

  // a ones' complement sum is 0xffff when the low half and the carries add up to it
  function automatic logic sum_good(input logic [15:0] low, input logic [15:0] carries);
    return low == ~carries;
  endfunction

  // port
  logic                 ready_q;
  logic                 hunt;
  logic                 in_frame;
  logic [BeatWidth-1:0] port_beat;
  logic                 accept;
  logic                 live;
  logic                 start;

  assign mac_rx_tready = ready_q;
  assign accept = mac_rx_tvalid && ready_q;
  assign live = accept && !hunt;
  assign start = live && !in_frame;

  // After a reset the MAC may be in mid-frame. A cycle without a beat, or a tlast beat whether
  // accepted or not, makes the next beat a frame start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      hunt      <= 1'b1;
      in_frame  <= 1'b0;
      port_beat <= '0;
    end else begin
      ready_q <= 1'b1;
      if (!mac_rx_tvalid || mac_rx_tlast) hunt <= 1'b0;
      if (live) begin
        in_frame <= !mac_rx_tlast;
        if (mac_rx_tlast) port_beat <= '0;
        else if (port_beat != BeatMax) port_beat <= port_beat + 1'b1;
      end
    end
  end

  // bytes of the TCP sum, picked from registers ahead of the beat
  logic                 tag_q;
  logic                 end_known;
  logic [BeatWidth-1:0] end_beat;
  logic [          2:0] end_lane;
  logic [          7:0] sum_lanes;

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      logic after_start;
      logic before_end;
      after_start = port_beat > SumFirstBeat
          || (port_beat == SumFirstBeat && 3'(l) >= (tag_q ? 3'd6 : 3'd2));
      before_end = !end_known || port_beat < end_beat || (port_beat == end_beat && 3'(l) <= end_lane);
      sum_lanes[l] = after_start && before_end;
    end
  end

  // parse stage
  logic                      p_valid;
  logic                      p_first;
  logic                      p_last;
  logic                      p_user;
  logic [BeatWidth-1:0]      p_beat;
  logic [DataWidth-1:0]      p_data;
  logic [KeepWidth-1:0]      p_keep;
  logic [          7:0]      p_sum_lanes;
  logic [DataWidth-1:0]      prev_data;
  logic [         15:0][7:0] bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) p_valid <= 1'b0;
    else p_valid <= live;
    if (live) begin
      p_first     <= start;
      p_last      <= mac_rx_tlast;
      p_user      <= mac_rx_tuser;
      p_beat      <= port_beat;
      p_data      <= mac_rx_tdata;
      p_keep      <= mac_rx_tkeep;
      p_sum_lanes <= sum_lanes;
    end
    if (p_valid) prev_data <= p_data;
  end

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      bytes[l]   = prev_data[8*l+:8];
      bytes[8+l] = p_data[8*l+:8];
    end
  end

  assign beat.valid = p_valid;
  assign beat.first = p_first;
  assign beat.last  = p_last;
  assign beat.index = p_beat;
  assign beat.data  = p_data;

  // fields
  logic        tag_here;
  logic [15:0] outer_type;
  logic [15:0] inner_type;
  logic        version_done;
  logic        total_len_done;
  logic        fragment_done;
  logic        protocol_done;
  logic        src_addr_done;
  logic        dst_addr_done;
  logic        src_port_done;
  logic        dst_port_done;
  logic        seq_done;
  logic        ack_done;
  logic        offset_done;
  logic        window_done;
  logic [ 7:0] version_value;
  logic [15:0] total_len_value;
  logic [13:0] fragment_value;
  logic [ 7:0] protocol_value;
  logic [31:0] src_addr_value;
  logic [31:0] dst_addr_value;
  logic [15:0] src_port_value;
  logic [15:0] dst_port_value;
  logic [31:0] seq_value;
  logic [31:0] ack_value;
  logic [ 3:0] offset_value;
  logic [ 5:0] flags_value;
  logic [15:0] window_value;

  assign outer_type = ending_at(bytes, TypeEnd & 7) [15:0];
  assign inner_type = ending_at(bytes, (TypeEnd + TagBytes) & 7) [15:0];
  assign tag_here   = p_valid && p_beat == BeatWidth'(TypeEnd >> 3) && outer_type == EtherTypeTag;

  // the tag register is clear in the EtherType beat, so a field ending there exists only untagged
  always_comb begin
    version_done    = p_valid && field_here(VersionEnd, tag_q, p_beat) && !tag_here;
    total_len_done  = p_valid && field_here(TotalLenEnd, tag_q, p_beat);
    fragment_done   = p_valid && field_here(FragmentEnd, tag_q, p_beat);
    protocol_done   = p_valid && field_here(ProtocolEnd, tag_q, p_beat);
    src_addr_done   = p_valid && field_here(SrcAddrEnd, tag_q, p_beat);
    dst_addr_done   = p_valid && field_here(DstAddrEnd, tag_q, p_beat);
    src_port_done   = p_valid && field_here(SrcPortEnd, tag_q, p_beat);
    dst_port_done   = p_valid && field_here(DstPortEnd, tag_q, p_beat);
    seq_done        = p_valid && field_here(SeqEnd, tag_q, p_beat);
    ack_done        = p_valid && field_here(AckEnd, tag_q, p_beat);
    offset_done     = p_valid && field_here(OffsetEnd, tag_q, p_beat);
    window_done     = p_valid && field_here(WindowEnd, tag_q, p_beat);

    version_value   = field_value(VersionEnd, tag_q, bytes) [7:0];
    total_len_value = field_value(TotalLenEnd, tag_q, bytes) [15:0];
    fragment_value  = field_value(FragmentEnd, tag_q, bytes) [13:0];
    protocol_value  = field_value(ProtocolEnd, tag_q, bytes) [7:0];
    src_addr_value  = field_value(SrcAddrEnd, tag_q, bytes) [31:0];
    dst_addr_value  = field_value(DstAddrEnd, tag_q, bytes) [31:0];
    src_port_value  = field_value(SrcPortEnd, tag_q, bytes) [15:0];
    dst_port_value  = field_value(DstPortEnd, tag_q, bytes) [15:0];
    seq_value       = field_value(SeqEnd, tag_q, bytes) [31:0];
    ack_value       = field_value(AckEnd, tag_q, bytes) [31:0];
    offset_value    = field_value(OffsetEnd, tag_q, bytes) [7:4];
    flags_value     = field_value(FlagsEnd, tag_q, bytes) [5:0];
    window_value    = field_value(WindowEnd, tag_q, bytes) [15:0];
  end

  // IPv4 header sum
  logic [           7:0]       ip_lanes;
  logic [           3:0][15:0] ip_words;
  logic [IpAccWidth-1:0]       ip_acc;
  logic [IpAccWidth-1:0]       ip_acc_next;
  logic                        ip_sum_bad;

  always_comb begin
    int ip_start;
    ip_start = IpStart + (tag_q || tag_here ? TagBytes : 0);
    for (int l = 0; l < 8; l++) begin
      int pos;
      pos = 8 * int'(p_beat[3:0]) + l;
      ip_lanes[l] = p_beat < BeatWidth'(8) && pos >= ip_start && pos < ip_start + IpHeaderBytes;
    end
    for (int k = 0; k < 4; k++) begin
      ip_words[k] = ip_lanes[2*k] ? {p_data[16*k+:8], p_data[16*k+8+:8]} : '0;
    end
    ip_acc_next = (p_first ? '0 : ip_acc) + IpAccWidth'(ip_words[0]) + IpAccWidth'(ip_words[1])
        + IpAccWidth'(ip_words[2]) + IpAccWidth'(ip_words[3]);
    ip_sum_bad = !sum_good(ip_acc[15:0], 16'(ip_acc[IpAccWidth-1:16]));
  end

  // TCP sum over the pseudo-header, header and payload, folded a little every beat
  logic [        16:0]       sum_seed;
  logic [AccWidth-1:0]       sum_acc;
  logic [AccWidth-1:0]       sum_next;
  logic [         3:0][15:0] sum_words;
  logic                      sum_ok;

  always_comb begin
    logic seeded;
    for (int k = 0; k < 4; k++) begin
      sum_words[k] = {
        p_sum_lanes[2*k] ? p_data[16*k+:8] : 8'h00, p_sum_lanes[2*k+1] ? p_data[16*k+8+:8] : 8'h00
      };
    end
    seeded = p_beat == SumFirstBeat;
    sum_next = (seeded ? AccWidth'(sum_seed) : AccWidth'(sum_acc[15:0]))
        + (seeded ? '0 : AccWidth'(sum_acc[AccWidth-1:16])) + AccWidth'(sum_words[0])
        + AccWidth'(sum_words[1]) + AccWidth'(sum_words[2]) + AccWidth'(sum_words[3]);
    sum_ok = sum_good(sum_next[15:0], 16'(sum_next[AccWidth-1:16]));
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      ip_acc  <= ip_acc_next;
      sum_acc <= sum_next;
    end
  end

  // checks that end within the beat
  logic [LenWidth-1:0] tcp_len;
  logic                ip_fault;
  logic                tcp_fault;
  logic                end_seen;
  logic                ip_fault_now;
  logic                tcp_fault_now;
  logic                end_now;

  always_comb begin
    ip_fault_now = (p_valid && p_beat == BeatWidth'(TypeEnd >> 3)
        && outer_type != EtherTypeIpv4 && outer_type != EtherTypeTag)
        || (p_valid && tag_q && p_beat == BeatWidth'((TypeEnd + TagBytes) >> 3)
        && inner_type != EtherTypeIpv4)
        || (version_done && version_value != VersionIhl)
        || (total_len_done && total_len_value < MinTotalLen)
        || (fragment_done && fragment_value != '0)
        || (protocol_done && protocol_value != IpProtoTcp)
        || (p_valid && p_beat == IpCheckBeat && ip_sum_bad);
    tcp_fault_now = offset_done && (offset_value < MinOffset || 16'({offset_value, 2'b00}) > tcp_len);
    end_now = end_known && (p_beat > end_beat || (p_beat == end_beat && p_keep[end_lane]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q     <= 1'b0;
      end_known <= 1'b0;
      end_seen  <= 1'b0;
      ip_fault  <= 1'b0;
      tcp_fault <= 1'b0;
    end else if (p_valid) begin
      if (p_first) begin
        tag_q     <= 1'b0;
        end_known <= 1'b0;
      end
      if (tag_here) tag_q <= 1'b1;
      if (total_len_done) end_known <= 1'b1;
      end_seen  <= !p_first && (end_seen || end_now);
      ip_fault  <= (!p_first && ip_fault) || ip_fault_now;
      tcp_fault <= (!p_first && tcp_fault) || tcp_fault_now;
    end
  end

  // lengths
  logic [LenWidth:0] end_before;
  logic [LenWidth:0] pay_end;

  assign end_before = (LenWidth + 1)'(total_len_value)
      + (LenWidth + 1)'(IpStart - 1 + (tag_q ? TagBytes : 0));

  always_ff @(posedge clk) begin
    if (total_len_done) begin
      end_beat <= BeatWidth'(end_before[LenWidth:3]);
      end_lane <= end_before[2:0];
      pay_end  <= end_before + 1'b1;
      tcp_len  <= total_len_value - 16'(IpHeaderBytes);
      sum_seed <= 17'(total_len_value) + PseudoConst;
    end
  end

  // 4-tuple against every connection
  logic [NumConns-1:0] src_addr_eq;
  logic [NumConns-1:0] dst_addr_eq;
  logic [NumConns-1:0] src_port_eq;
  logic [NumConns-1:0] dst_port_eq;
  logic [NumConns-1:0] candidates;
  logic [NumConns-1:0] lowest;
  logic [ConnWidth-1:0] lowest_conn;
  btw_tcp_state_e lowest_state;
  logic match_now;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumConns; c++) begin
      if (src_addr_done) src_addr_eq[c] <= src_addr_value == cfg[c].remote_ip;
      if (dst_addr_done) dst_addr_eq[c] <= dst_addr_value == cfg[c].local_ip;
      if (src_port_done) src_port_eq[c] <= src_port_value == cfg[c].remote_port;
      if (dst_port_done) dst_port_eq[c] <= dst_port_value == cfg[c].local_port;
    end
  end

  // The state is read at the beat after the ports, beat 5 or 6, which is at least 5 cycles after
  // the verdict of a frame that arrived back to back, and the connection unit applies a summary
  // within 3 cycles of it.
  assign match_now = p_valid && p_beat == (tag_q ? 6 : 5);

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      candidates[c] = src_addr_eq[c] && dst_addr_eq[c] && src_port_eq[c] && dst_port_eq[c]
          && state[c] != StClosed;
    end
    lowest       = '0;
    lowest_conn  = '0;
    lowest_state = StClosed;
    for (int c = NumConns - 1; c >= 0; c--) begin
      if (candidates[c]) begin
        lowest       = '0;
        lowest[c]    = 1'b1;
        lowest_conn  = ConnWidth'(c);
        lowest_state = state[c];
      end
    end
  end

  logic                           matched;
  logic           [ NumConns-1:0] conn_oh;
  logic           [ConnWidth-1:0] conn;
  btw_tcp_state_e                 conn_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matched <= 1'b0;
      conn_oh <= '0;
    end else if (p_valid && p_first) begin
      matched <= 1'b0;
    end else if (match_now) begin
      matched <= candidates != '0;
      conn_oh <= lowest;
    end
    if (match_now) begin
      conn       <= lowest_conn;
      conn_state <= lowest_state;
    end
  end

  // TCP header
  logic        [     NumConns-1:0][SeqWidth-1:0] diff;
  logic        [     LenWidth-1:0]               length;
  logic        [     SeqWidth-1:0]               seq;
  logic        [     SeqWidth-1:0]               ack;
  logic        [     SeqWidth-1:0]               ack_before;
  logic        [              5:0]               flags;
  logic        [  WindowWidth-1:0]               window;
  logic        [     LenWidth-1:0]               seg_length;
  logic signed [   FloorWidth-1:0]               fit_floor;
  logic        [PayStartWidth-1:0]               pay_start;
  logic        [     NumConns-1:0][LenWidth-1:0] gap;
  logic        [     NumConns-1:0]               gap_small;

  always_comb begin
    for (int c = 0; c < NumConns; c++) diff[c] = rcv_nxt[c] - seq_value;
    length = tcp_len - LenWidth'({offset_value, 2'b00});
  end

  // RCV.NXT is read at the sequence number beat, beat 5, at least 5 cycles after the verdict
  // edge of a frame that arrived back to back, which is the edge that writes it.
  always_ff @(posedge clk) begin
    if (seq_done) begin
      seq <= seq_value;
      for (int c = 0; c < NumConns; c++) begin
        gap[c]       <= diff[c][LenWidth-1:0];
        gap_small[c] <= diff[c][SeqWidth-1:LenWidth] == '0;
      end
    end
    if (ack_done) begin
      ack        <= ack_value;
      ack_before <= ack_value - 1'b1;
    end
    if (offset_done) begin
      flags <= flags_value;
      seg_length <= length;
      // The free count is read at the data offset beat, beat 5 or 6. The last m_rx entry of the
      // frame before is pushed 2 cycles after its verdict, which is earlier.
      fit_floor <= FloorWidth'(length) - FloorWidth'({fifo_free, 3'b000});
      pay_start  <= PayStartWidth'(PayStartBase + (tag_q ? TagBytes : 0))
          + PayStartWidth'({offset_value, 2'b00});
    end
    if (window_done) window <= window_value;
  end

  always_comb begin
    head.matched    = matched;
    head.conn_oh    = conn_oh;
    head.conn       = conn;
    head.state      = conn_state;
    head.flags      = flags;
    head.seq        = seq;
    head.ack        = ack;
    head.ack_before = ack_before;
    head.window     = window;
    head.length     = seg_length;
    head.fit_floor  = fit_floor;
    head.pay_start  = pay_start;
    head.pay_end    = pay_end;
    head.gap        = gap;
    head.gap_small  = gap_small;
  end

  // options
  btw_tcp_rx_opt u_opt (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (p_valid),
      .first    (p_first),
      .index    (p_beat),
      .tag      (tag_q),
      .prev_data(prev_data),
      .data     (p_data),
      .area_end (pay_start),
      .found    (mss_found),
      .value    (mss)
  );

  // strobes and the verdict rows
  assign mark.start   = p_valid && p_first;
  assign mark.decide  = p_valid && p_beat == (tag_q ? 7 : 6);
  assign mark.clean   = !ip_fault && !tcp_fault;
  assign mark.verdict = p_valid && p_last;
  assign mark.mac_bad = p_user;
  assign mark.ip_bad  = p_first || ip_fault || ip_fault_now || !(end_seen || end_now);
  assign mark.tcp_bad = tcp_fault || tcp_fault_now || !sum_ok;

endmodule
