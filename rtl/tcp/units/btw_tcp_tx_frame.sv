module btw_tcp_tx_frame
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    output logic [DataWidth-1:0] mac_tx_tdata,
    output logic [KeepWidth-1:0] mac_tx_tkeep,
    output logic                 mac_tx_tvalid,
    input  logic                 mac_tx_tready,
    output logic                 mac_tx_tlast,
    output logic                 mac_tx_tuser,

    input  logic                   desc_valid,
    input  logic [  ConnWidth-1:0] desc_conn,
    input  logic                   desc_data,
    input  logic [SlotIdWidth-1:0] desc_slot,
    input  logic [            5:0] desc_flags,
    input  logic                   desc_from_ctl,
    input  logic                   desc_seq_from_max,
    input  logic [   SeqWidth-1:0] desc_seq,
    input  logic                   cancel,
    output logic                   take,

    input btw_tcp_slot_kind_e [NumSlots-1:0]                  slot_kind,
    input logic               [NumSlots-1:0][   SeqWidth-1:0] slot_seq,
    input logic               [NumSlots-1:0][MsgLenWidth-1:0] slot_length,
    input logic               [NumSlots-1:0][   SumWidth-1:0] slot_sum,
    input logic               [NumSlots-1:0]                  slot_held,

    output logic [      NumSlots-1:0]                rd_en,
    output logic [SlotIndexWidth-1:0]                rd_index,
    input  logic [      NumSlots-1:0][DataWidth-1:0] rd_data,
    output logic                                     release_valid,
    output logic [   SlotIdWidth-1:0]                release_slot,

    input  logic                 commit_now,
    input  logic                 abort_now,
    output logic                 held_drop,
    output logic                 stretch_valid,
    output logic [ConnWidth-1:0] stretch_conn,
    output logic [ SeqWidth-1:0] stretch_sch,

    input btw_tcp_conn_cfg_t [     NumConns-1:0]               cfg,
    input logic              [     NumConns-1:0][SeqWidth-1:0] rcv_nxt,
    input logic              [     NumConns-1:0][SeqWidth-1:0] max,
    input logic              [     NumConns-1:0]               fin_sent,
    input logic              [FrameLenWidth-1:0]               max_frame,

    output logic                 wire_busy,
    output logic                 wire_moves_max,
    output logic [ConnWidth-1:0] cur_conn,
    output logic                 cur_data,
    output logic                 cur_retrans,
    output logic                 cur_from_ctl,
    output logic [          5:0] cur_flags,
    output logic [ SeqWidth-1:0] cur_end_seq
);

  localparam int BeatWidth = FrameLenWidth - 3;
  localparam int HeaderBytes = 64;
  localparam int HeaderBeats = HeaderBytes / 8;
  localparam int ReadWidth = SlotIndexWidth + 1;
  localparam int PlainHeaderBytes = EthHeaderBytes + IpHeaderBytes + TcpHeaderBytes;

  function automatic logic [7:0] keep_through(input logic [2:0] last_lane);
    return 8'hff >> (3'd7 - last_lane);
  endfunction

  function automatic logic [DataWidth-1:0] lanes_of(input logic [DataWidth-1:0] big_endian);
    logic [DataWidth-1:0] lanes;
    for (int i = 0; i < 8; i++) lanes[8*i+:8] = big_endian[DataWidth-8-8*i+:8];
    return lanes;
  endfunction

  function automatic logic [DataWidth-1:0] bytes_of(input logic [7:0] keep);
    logic [DataWidth-1:0] mask;
    for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{keep[i]}};
    return mask;
  endfunction

  // frame on the wire
  logic cur_valid;
  logic [SlotIdWidth-1:0] cur_slot;
  logic cur_tag;
  logic [SeqWidth-1:0] cur_seq;
  logic [SeqWidth-1:0] cur_ack;
  logic [MsgLenWidth-1:0] cur_length;
  logic [SumWidth-1:0] cur_sum;
  logic [BeatWidth-1:0] cur_beat;
  logic [BeatWidth-1:0] cur_last_beat;
  logic [7:0] cur_last_keep;
  logic [BeatWidth-1:0] cur_end_beat;
  logic [7:0] cur_end_keep;
  logic [BeatWidth-1:0] cur_stretch_beat;
  logic [7:0] cur_stretch_keep;
  logic [ReadWidth-1:0] cur_read_next;
  logic [ReadWidth-1:0] cur_read_last;
  logic cur_released;
  logic cur_undecided;
  logic cur_abort;
  logic [DataWidth-17:0] carry;

  // descriptor as taken
  logic desc_tag;
  logic [MsgLenWidth-1:0] desc_length;
  logic [FrameLenWidth-1:0] desc_header_bytes;
  logic [FrameLenWidth-1:0] desc_data_end;
  logic [FrameLenWidth-1:0] desc_frame_bytes;
  logic [FrameLenWidth-1:0] stretch_bytes;
  logic [ReadWidth-1:0] desc_read_last;
  logic [DataWidth-1:0] first_beat;

  assign desc_tag = cfg[desc_conn].tag_enable;
  assign desc_length = desc_data ? slot_length[desc_slot] : '0;
  assign desc_header_bytes = FrameLenWidth'(PlainHeaderBytes) +
      (desc_tag ? FrameLenWidth'(TagBytes) : '0) +
      (desc_flags[FlagSyn] ? FrameLenWidth'(MssOptionBytes) : '0);
  assign desc_data_end = desc_header_bytes + FrameLenWidth'(desc_length);
  assign desc_frame_bytes = desc_data_end < FrameLenWidth'(MinFrameBytes) ?
      FrameLenWidth'(MinFrameBytes) : desc_data_end;
  assign stretch_bytes = max_frame - 1'b1;
  assign desc_read_last = ReadWidth'((desc_length - 1'b1) >> 3);
  assign first_beat = lanes_of({cfg[desc_conn].remote_mac, cfg[desc_conn].local_mac[47:32]});

  logic out_free;
  logic load;

  assign out_free = !mac_tx_tvalid || mac_tx_tready;
  assign take = run && desc_valid && !cancel && !cur_valid && out_free;
  assign load = cur_valid && out_free;

  // header of the current frame
  logic [MacAddrWidth-1:0] local_mac;
  logic [MacAddrWidth-1:0] remote_mac;
  logic [TagWidth-1:0] tag_tci;
  logic [IpAddrWidth-1:0] local_ip;
  logic [IpAddrWidth-1:0] remote_ip;
  logic [PortWidth-1:0] local_port;
  logic [PortWidth-1:0] remote_port;
  logic [WindowWidth-1:0] window;
  logic [MssWidth-1:0] local_mss;
  logic cur_syn;
  logic [15:0] ip_length;
  logic [15:0] tcp_length;
  logic [15:0] offset_flags;
  logic [15:0] ip_csum;
  logic [15:0] tcp_csum;
  logic [31:0] option;
  logic [8*(IpHeaderBytes+TcpHeaderBytes+MssOptionBytes)-1:0] ip_tcp;
  logic [8*HeaderBytes-1:0] header;
  logic [HeaderBeats-1:0][DataWidth-1:0] header_beats;

  assign local_mac = cfg[cur_conn].local_mac;
  assign remote_mac = cfg[cur_conn].remote_mac;
  assign tag_tci = cfg[cur_conn].tag_tci;
  assign local_ip = cfg[cur_conn].local_ip;
  assign remote_ip = cfg[cur_conn].remote_ip;
  assign local_port = cfg[cur_conn].local_port;
  assign remote_port = cfg[cur_conn].remote_port;
  assign window = cfg[cur_conn].rcv_window;
  assign local_mss = cfg[cur_conn].local_mss;
  assign cur_syn = cur_flags[FlagSyn];
  assign tcp_length = 16'(TcpHeaderBytes) + (cur_syn ? 16'(MssOptionBytes) : '0) + 16'(cur_length);
  assign ip_length = tcp_length + 16'(IpHeaderBytes);
  assign offset_flags = {cur_syn ? 4'd6 : 4'd5, 6'b0, cur_flags};
  assign option = cur_syn ? {8'd2, 8'd4, local_mss} : '0;

  btw_tcp_tx_csum u_csum (
      .clk         (clk),
      .local_ip    (local_ip),
      .remote_ip   (remote_ip),
      .local_port  (local_port),
      .remote_port (remote_port),
      .window      (window),
      .seq         (cur_seq),
      .ack         (cur_ack),
      .ip_length   (ip_length),
      .tcp_length  (tcp_length),
      .offset_flags(offset_flags),
      .syn         (cur_syn),
      .mss         (local_mss),
      .payload_sum (cur_sum),
      .ip_csum     (ip_csum),
      .tcp_csum    (tcp_csum)
  );

  assign ip_tcp = {
    8'h45,
    8'h00,
    ip_length,
    16'h0000,
    16'h4000,
    IpTtl,
    IpProtoTcp,
    ip_csum,
    local_ip,
    remote_ip,
    local_port,
    remote_port,
    cur_seq,
    cur_ack,
    offset_flags,
    window,
    tcp_csum,
    16'h0000,
    option
  };

  assign header = cur_tag ?
      {remote_mac, local_mac, EtherTypeTag, tag_tci, EtherTypeIpv4, ip_tcp, 16'h0} :
      {remote_mac, local_mac, EtherTypeIpv4, ip_tcp, 48'h0};

  for (genvar b = 0; b < HeaderBeats; b++) begin : g_header
    assign header_beats[b] = lanes_of(header[8*HeaderBytes-DataWidth*(b+1)+:DataWidth]);
  end

  // payload, moved from lane 0 of the slot to frame byte 54 (58 with the tag)
  logic [BeatWidth-1:0] first_payload_beat;
  logic payload_beat;
  logic [DataWidth-17:0] payload_carry;
  logic [DataWidth-1:0] payload_shifted;
  logic [7:0] payload_keep;
  logic [DataWidth-1:0] beat_data;

  assign first_payload_beat = cur_tag ? BeatWidth'(7) : BeatWidth'(6);
  assign payload_beat = cur_data && cur_beat >= first_payload_beat;
  assign payload_carry = cur_beat == first_payload_beat ? '0 : carry;
  assign payload_shifted = cur_tag ? {rd_data[cur_slot][47:0], payload_carry[47:32]} :
      {rd_data[cur_slot][15:0], payload_carry};
  assign payload_keep = !payload_beat || cur_beat > cur_end_beat ? 8'h00 :
      cur_beat == cur_end_beat ? cur_end_keep : 8'hff;

  assign beat_data = (cur_beat < BeatWidth'(HeaderBeats) ? header_beats[cur_beat[2:0]] : '0) |
      (payload_shifted & bytes_of(
      payload_keep
  ));

  // frame end: normal, stretched for an undecided message, or with the error flag
  logic abort_end;
  logic undecided;
  logic at_end;
  logic stretch_end;
  logic beat_last;
  logic beat_user;
  logic [7:0] beat_keep;
  logic read_now;

  assign abort_end = cur_abort || (cur_undecided && abort_now);
  assign undecided = cur_undecided && !commit_now;
  assign at_end = cur_beat >= cur_last_beat;
  assign stretch_end = !abort_end && at_end && undecided && cur_beat >= cur_stretch_beat;

  always_comb begin
    beat_last = 1'b0;
    beat_user = 1'b0;
    beat_keep = 8'hff;
    if (abort_end) begin
      beat_last = 1'b1;
      beat_user = 1'b1;
      if (cur_beat == cur_last_beat) beat_keep = cur_last_keep;
    end else if (at_end && !undecided) begin
      beat_last = 1'b1;
      if (cur_beat == cur_last_beat) beat_keep = cur_last_keep;
    end else if (stretch_end) begin
      beat_last = 1'b1;
      beat_user = 1'b1;
      beat_keep = cur_beat == cur_last_beat ? cur_last_keep : cur_stretch_keep;
    end
  end

  // the slot read one beat ahead, held in the array's output register
  assign read_now = load && payload_beat && cur_read_next <= cur_read_last;

  always_comb begin
    rd_en = '0;
    rd_index = '0;
    if (take && desc_data) begin
      rd_en[desc_slot] = 1'b1;
    end else if (read_now) begin
      rd_en[cur_slot] = 1'b1;
      rd_index = cur_read_next[SlotIndexWidth-1:0];
    end
  end

  // the slot is free once its last beat has been read
  always_comb begin
    release_valid = 1'b0;
    release_slot  = cur_slot;
    if (take && desc_data && desc_read_last == '0) begin
      release_valid = 1'b1;
      release_slot  = desc_slot;
    end else if (load && !cur_released && (beat_last || (read_now && cur_read_next == cur_read_last))) begin
      release_valid = 1'b1;
    end
  end

  assign held_drop = load && stretch_end;
  assign stretch_valid = held_drop;
  assign stretch_conn = cur_conn;
  assign stretch_sch = cur_seq;

  assign wire_busy = cur_valid || mac_tx_tvalid;
  assign wire_moves_max = cur_data || cur_flags[FlagFin];

  // output beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_tx_tvalid <= 1'b0;
      mac_tx_tdata  <= '0;
      mac_tx_tkeep  <= '0;
      mac_tx_tlast  <= 1'b0;
      mac_tx_tuser  <= 1'b0;
    end else if (take) begin
      mac_tx_tvalid <= 1'b1;
      mac_tx_tdata  <= first_beat;
      mac_tx_tkeep  <= 8'hff;
      mac_tx_tlast  <= 1'b0;
      mac_tx_tuser  <= 1'b0;
    end else if (load) begin
      mac_tx_tvalid <= 1'b1;
      mac_tx_tdata  <= beat_data;
      mac_tx_tkeep  <= beat_keep;
      mac_tx_tlast  <= beat_last;
      mac_tx_tuser  <= beat_user;
    end else if (mac_tx_tready) begin
      mac_tx_tvalid <= 1'b0;
    end
  end

  // current frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_conn <= '0;
      cur_data <= 1'b0;
      cur_slot <= '0;
      cur_flags <= '0;
      cur_from_ctl <= 1'b0;
      cur_retrans <= 1'b0;
      cur_tag <= 1'b0;
      cur_seq <= '0;
      cur_ack <= '0;
      cur_length <= '0;
      cur_sum <= '0;
      cur_beat <= '0;
      cur_last_beat <= '0;
      cur_last_keep <= '0;
      cur_end_beat <= '0;
      cur_end_keep <= '0;
      cur_stretch_beat <= '0;
      cur_stretch_keep <= '0;
      cur_read_next <= '0;
      cur_read_last <= '0;
      cur_released <= 1'b1;
      cur_undecided <= 1'b0;
      cur_abort <= 1'b0;
    end else if (take) begin
      cur_valid <= 1'b1;
      cur_conn <= desc_conn;
      cur_data <= desc_data;
      cur_slot <= desc_slot;
      cur_flags <= desc_flags;
      cur_from_ctl <= desc_from_ctl;
      cur_retrans <= desc_data && slot_kind[desc_slot] == SlotRetrans;
      cur_tag <= desc_tag;
      if (desc_data) cur_seq <= slot_seq[desc_slot];
      else if (desc_seq_from_max) cur_seq <= max[desc_conn] + SeqWidth'(fin_sent[desc_conn]);
      else cur_seq <= desc_seq;
      cur_ack <= desc_flags[FlagAck] ? rcv_nxt[desc_conn] : '0;
      cur_length <= desc_length;
      cur_sum <= desc_data ? slot_sum[desc_slot] : '0;
      cur_beat <= BeatWidth'(1);
      cur_last_beat <= BeatWidth'((desc_frame_bytes - 1'b1) >> 3);
      cur_last_keep <= keep_through(3'(desc_frame_bytes - 1'b1));
      cur_end_beat <= BeatWidth'((desc_data_end - 1'b1) >> 3);
      cur_end_keep <= keep_through(3'(desc_data_end - 1'b1));
      cur_stretch_beat <= BeatWidth'(stretch_bytes >> 3);
      cur_stretch_keep <= keep_through(stretch_bytes[2:0]);
      cur_read_next <= ReadWidth'(1);
      cur_read_last <= desc_read_last;
      cur_released <= !desc_data || desc_read_last == '0;
      cur_undecided <= desc_data && slot_held[desc_slot] && !commit_now;
      cur_abort <= 1'b0;
    end else if (load) begin
      if (beat_last) cur_valid <= 1'b0;
      cur_beat <= cur_beat + 1'b1;
      if (read_now) cur_read_next <= cur_read_next + 1'b1;
      if (release_valid) cur_released <= 1'b1;
      if (commit_now) cur_undecided <= 1'b0;
      if (abort_end) begin
        cur_undecided <= 1'b0;
        cur_abort <= 1'b0;
      end
    end else if (cur_valid) begin
      if (commit_now) cur_undecided <= 1'b0;
      if (cur_undecided && abort_now) begin
        cur_undecided <= 1'b0;
        cur_abort <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && payload_beat) carry <= rd_data[cur_slot][DataWidth-1:16];
    cur_end_seq <= cur_seq + SeqWidth'(cur_length);
  end

endmodule
