module btw_rx_parse
  import btw_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // the line number only names the instance
    parameter bit Line = LineA
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic             [           63:0]       s_tdata,
    input  logic             [            7:0]       s_tkeep,
    input  logic                                     s_tvalid,
    input  logic                                     s_tlast,
    input  logic                                     s_tuser,
    output logic                                     s_tready,
    input  btw_rx_line_cfg_t                         cfg,
    input  logic             [NumSessions-1:0][31:0] session_id,
    input  logic                                     init_busy,
           btw_rec_if.parse                          rec,
    output logic             [ RxCounters-1:0]       cnt_inc
);

  localparam int BeatWidth = 6;
  localparam int PosWidth = 9;
  localparam int CountWidth = $clog2(MaxRecords + 1);
  localparam int WordsPerBeat = 4;
  localparam logic [BeatWidth-1:0] BeatMax = '1;

  // byte positions without a tag, which moves every field after the first EtherType by four
  localparam logic [PosWidth-1:0] TagBytes = 4;
  localparam logic [PosWidth-1:0] TypeEnd = 13;
  localparam logic [PosWidth-1:0] InnerTypeEnd = TypeEnd + TagBytes;
  localparam logic [PosWidth-1:0] IpStart = 14;
  localparam logic [PosWidth-1:0] VersionEnd = 14;
  localparam logic [PosWidth-1:0] IpLengthEnd = 17;
  localparam logic [PosWidth-1:0] FragmentEnd = 21;
  localparam logic [PosWidth-1:0] ProtocolEnd = 23;
  localparam logic [PosWidth-1:0] PseudoStart = 26;
  localparam logic [PosWidth-1:0] DstAddrEnd = 33;
  localparam logic [PosWidth-1:0] UdpStart = 34;
  localparam logic [PosWidth-1:0] DstPortEnd = 37;
  localparam logic [PosWidth-1:0] UdpLengthStart = 38;
  localparam logic [PosWidth-1:0] UdpLengthEnd = 39;
  localparam logic [PosWidth-1:0] UdpChecksumEnd = 41;
  localparam logic [PosWidth-1:0] SessionEnd = 45;
  localparam logic [PosWidth-1:0] FirstSeqEnd = 53;
  localparam logic [PosWidth-1:0] CountEnd = 55;
  localparam logic [PosWidth-1:0] RecordStart = 58;
  localparam logic [PosWidth-1:0] QuantityEnd = 11;
  localparam logic [BeatWidth-1:0] RecordBeats = BeatWidth'(RecordBytes / 8);

  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [7:0] VersionIhl = 8'h45;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [16:0] IpHeaderBytes = 20;
  localparam logic [15:0] FeedOverhead = 16'(8 + FeedHeaderBytes);
  localparam logic [15:0] MaxCount = 16'(MaxRecords);

  // header faults, first in frame byte order at bit 0
  typedef struct packed {
    logic feed;
    logic no_match;
    logic ip_csum;
    logic ip_hdr;
    logic eth;
  } fault_t;

  function automatic logic [PosWidth-1:0] place(input logic [PosWidth-1:0] base, input logic tag);
    return base + (tag ? TagBytes : '0);
  endfunction

  function automatic logic ends_here(input logic [PosWidth-1:0] pos,
                                     input logic [BeatWidth-1:0] beat, input logic [7:0] keep);
    return beat == pos[PosWidth-1:3] && keep[pos[2:0]];
  endfunction

  // the eight bytes that end at a lane of the newest beat, last byte least significant
  function automatic logic [63:0] tail(input logic [23:0][7:0] bytes, input logic [2:0] lane);
    logic [63:0] value;
    value = '0;
    for (int l = 0; l < 8; l++) begin
      if (lane == l[2:0]) begin
        for (int b = 0; b < 8; b++) value[8*b+:8] = bytes[16+l-b];
      end
    end
    return value;
  endfunction

  // ones' complement sum is 0xffff when the low half equals the complement of the carries
  function automatic logic sum_verifies(input logic [23:0] total);
    return total[15:0] == ~{8'h00, total[23:16]};
  endfunction

  // port register
  logic                                     ready_q;
  logic                                     hunt;
  logic                                     in_frame;
  logic             [  BeatWidth-1:0]       port_beat;
  logic                                     accept;
  logic                                     live;
  logic                                     start;

  logic                                     p_valid;
  logic                                     p_first;
  logic                                     p_last;
  logic                                     p_user;
  logic             [  BeatWidth-1:0]       p_beat;
  logic             [           63:0]       p_data;
  logic             [            7:0]       p_keep;

  btw_rx_line_cfg_t                         frame_cfg;
  logic             [NumSessions-1:0][31:0] frame_sid;
  logic                                     frame_init;

  assign s_tready = ready_q;
  assign accept   = s_tvalid && ready_q;
  assign live     = accept && !hunt;
  assign start    = live && !in_frame;

  // After a reset the line may be mid-frame. A cycle without a beat, or a tlast
  // beat whether accepted or not, marks the next beat as a frame start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      hunt      <= 1'b1;
      in_frame  <= 1'b0;
      port_beat <= '0;
    end else begin
      ready_q <= 1'b1;
      if (!s_tvalid || s_tlast) hunt <= 1'b0;
      if (live) begin
        in_frame <= !s_tlast;
        if (s_tlast) port_beat <= '0;
        else if (port_beat != BeatMax) port_beat <= port_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid    <= 1'b0;
      p_first    <= 1'b0;
      p_last     <= 1'b0;
      frame_init <= 1'b0;
    end else begin
      p_valid <= live;
      if (live) begin
        p_first <= start;
        p_last  <= s_tlast;
      end
      if (start) frame_init <= init_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (live) begin
      p_user <= s_tuser;
      p_beat <= port_beat;
      p_data <= s_tdata;
      p_keep <= s_tkeep;
    end
    if (start) begin
      frame_cfg <= cfg;
      frame_sid <= session_id;
    end
  end

  // byte window over the last three beats
  logic [63:0] older;
  logic [63:0] oldest;
  logic [23:0][7:0] window;

  always_ff @(posedge clk) begin
    if (p_valid) begin
      older  <= p_data;
      oldest <= older;
    end
  end

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      window[b]    = oldest[8*b+:8];
      window[8+b]  = older[8*b+:8];
      window[16+b] = p_data[8*b+:8];
    end
  end

  // header fields
  logic vlan_q;
  logic type_done;
  logic [15:0] type_value;
  logic inner_done;
  logic [15:0] inner_value;
  logic version_done;
  logic ip_length_done;
  logic fragment_done;
  logic protocol_done;
  logic dst_addr_done;
  logic dst_port_done;
  logic udp_length_done;
  logic udp_checksum_done;
  logic session_done;
  logic first_seq_done;
  logic count_done;
  logic [PosWidth-1:0] version_pos;
  logic [PosWidth-1:0] ip_length_pos;
  logic [PosWidth-1:0] fragment_pos;
  logic [PosWidth-1:0] protocol_pos;
  logic [PosWidth-1:0] dst_addr_pos;
  logic [PosWidth-1:0] dst_port_pos;
  logic [PosWidth-1:0] udp_length_pos;
  logic [PosWidth-1:0] udp_checksum_pos;
  logic [PosWidth-1:0] session_pos;
  logic [PosWidth-1:0] first_seq_pos;
  logic [PosWidth-1:0] count_pos;
  logic [PosWidth-1:0] qty_pos;
  logic [7:0] version_value;
  logic [15:0] ip_length_value;
  logic [15:0] fragment_value;
  logic [7:0] protocol_value;
  logic [31:0] dst_addr_value;
  logic [15:0] dst_port_value;
  logic [15:0] udp_length_value;
  logic [15:0] udp_checksum_value;
  logic [31:0] session_value;
  logic [63:0] first_seq_value;
  logic [15:0] count_value;
  logic vlan_here;
  fault_t fault_now;

  logic [15:0] ip_length_q;
  logic [15:0] udp_length_q;
  logic [16:0] end_pos;
  logic checksum_off;
  logic [NumSessions-1:0] addr_equal;
  logic [NumSessions-1:0] port_equal;
  logic [NumSessions-1:0] session_equal;
  logic [CountWidth-1:0] count_q;

  assign type_done   = p_valid && ends_here(TypeEnd, p_beat, p_keep);
  assign type_value  = 16'(tail(window, TypeEnd[2:0]));
  assign vlan_here   = type_done && type_value == EtherTypeVlan;
  assign inner_done  = p_valid && vlan_q && ends_here(InnerTypeEnd, p_beat, p_keep);
  assign inner_value = 16'(tail(window, InnerTypeEnd[2:0]));

  always_comb begin
    version_pos      = place(VersionEnd, vlan_q);
    ip_length_pos    = place(IpLengthEnd, vlan_q);
    fragment_pos     = place(FragmentEnd, vlan_q);
    protocol_pos     = place(ProtocolEnd, vlan_q);
    dst_addr_pos     = place(DstAddrEnd, vlan_q);
    dst_port_pos     = place(DstPortEnd, vlan_q);
    udp_length_pos   = place(UdpLengthEnd, vlan_q);
    udp_checksum_pos = place(UdpChecksumEnd, vlan_q);
    session_pos      = place(SessionEnd, vlan_q);
    first_seq_pos    = place(FirstSeqEnd, vlan_q);
    count_pos        = place(CountEnd, vlan_q);
    qty_pos          = place(RecordStart + QuantityEnd, vlan_here);
  end

  // the tag register is clear until the EtherType beat has passed, so a field ending in that beat
  // exists only without a tag
  always_comb begin
    version_done       = p_valid && ends_here(version_pos, p_beat, p_keep) && !vlan_here;
    ip_length_done     = p_valid && ends_here(ip_length_pos, p_beat, p_keep);
    fragment_done      = p_valid && ends_here(fragment_pos, p_beat, p_keep);
    protocol_done      = p_valid && ends_here(protocol_pos, p_beat, p_keep);
    dst_addr_done      = p_valid && ends_here(dst_addr_pos, p_beat, p_keep);
    dst_port_done      = p_valid && ends_here(dst_port_pos, p_beat, p_keep);
    udp_length_done    = p_valid && ends_here(udp_length_pos, p_beat, p_keep);
    udp_checksum_done  = p_valid && ends_here(udp_checksum_pos, p_beat, p_keep);
    session_done       = p_valid && ends_here(session_pos, p_beat, p_keep);
    first_seq_done     = p_valid && ends_here(first_seq_pos, p_beat, p_keep);
    count_done         = p_valid && ends_here(count_pos, p_beat, p_keep);

    version_value      = 8'(tail(window, version_pos[2:0]));
    ip_length_value    = 16'(tail(window, ip_length_pos[2:0]));
    fragment_value     = 16'(tail(window, fragment_pos[2:0]));
    protocol_value     = 8'(tail(window, protocol_pos[2:0]));
    dst_addr_value     = 32'(tail(window, dst_addr_pos[2:0]));
    dst_port_value     = 16'(tail(window, dst_port_pos[2:0]));
    udp_length_value   = 16'(tail(window, udp_length_pos[2:0]));
    udp_checksum_value = 16'(tail(window, udp_checksum_pos[2:0]));
    session_value      = 32'(tail(window, session_pos[2:0]));
    first_seq_value    = tail(window, first_seq_pos[2:0]);
    count_value        = 16'(tail(window, count_pos[2:0]));
  end

  // checks complete within the beat
  always_comb begin
    fault_now = '0;
    fault_now.eth = (type_done && type_value != EtherTypeIpv4 && type_value != EtherTypeVlan)
        || (inner_done && inner_value != EtherTypeIpv4);
    fault_now.ip_hdr = (version_done && version_value != VersionIhl)
        || (fragment_done && (fragment_value & 16'h3fff) != '0)
        || (protocol_done && protocol_value != ProtocolUdp);
    fault_now.feed = (udp_length_done
        && {1'b0, ip_length_q} != {1'b0, udp_length_value} + IpHeaderBytes)
        || (count_done && (count_value == '0 || count_value > MaxCount
        || udp_length_q != FeedOverhead + {count_value[10:0], 5'd0}));
  end

  always_ff @(posedge clk) begin
    if (ip_length_done) begin
      ip_length_q <= ip_length_value;
      end_pos     <= 17'(ip_length_value) + 17'(place(IpStart - 1, vlan_q));
    end
    if (udp_length_done) udp_length_q <= udp_length_value;
    if (udp_checksum_done) checksum_off <= udp_checksum_value == '0;
    for (int s = 0; s < NumSessions; s++) begin
      if (dst_addr_done) addr_equal[s] <= dst_addr_value == frame_cfg.ip_addr[s];
      if (dst_port_done) begin
        port_equal[s] <= dst_port_value == frame_cfg.udp_port[s] && frame_cfg.udp_port[s] != '0;
      end
      if (session_done) session_equal[s] <= session_value == frame_sid[s];
    end
  end

  // checksum words
  logic [WordsPerBeat-1:0] udp_take;
  logic [WordsPerBeat-1:0] udp_twice;
  logic [WordsPerBeat-1:0] p_udp_take;
  logic [WordsPerBeat-1:0] p_udp_twice;
  logic [WordsPerBeat-1:0][16:0] udp_word;
  logic [WordsPerBeat-1:0][15:0] ip_word;
  logic [17:0] ip_beat_sum;
  logic [23:0] udp_acc;
  logic [23:0] udp_total;

  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      logic [PosWidth-1:0] word_pos;
      logic [15:0] word;
      word_pos = {p_beat, 3'(2 * k)};
      word = {p_keep[2*k] ? p_data[16*k+:8] : 8'h00, p_keep[2*k+1] ? p_data[16*k+8+:8] : 8'h00};
      ip_word[k] = word_pos >= place(IpStart, vlan_q) && word_pos < place(UdpStart, vlan_q) ? word :
          '0;
      if (!p_udp_take[k]) udp_word[k] = '0;
      else if (p_udp_twice[k]) udp_word[k] = {word, 1'b0};
      else udp_word[k] = {1'b0, word};
    end
    ip_beat_sum = 18'(ip_word[0]) + 18'(ip_word[1]) + 18'(ip_word[2]) + 18'(ip_word[3]);
    udp_total = udp_acc + 24'(udp_word[0]) + 24'(udp_word[1]) + 24'(udp_word[2]) + 24'(udp_word[3]);
  end

  // udp words are picked at the port to keep the end-of-frame sum short. The tag they depend on is
  // known before the fourth beat, the first that holds such a word.
  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      logic [PosWidth-1:0] word_pos;
      word_pos = {port_beat, 3'(2 * k)};
      udp_take[k] = word_pos >= place(PseudoStart, vlan_q);
      // the udp length is also the pseudo-header length, so it is added twice
      udp_twice[k] = word_pos == place(UdpLengthStart, vlan_q);
    end
  end

  always_ff @(posedge clk) begin
    if (live) begin
      p_udp_take  <= udp_take;
      p_udp_twice <= udp_twice;
    end
    if (p_valid) udp_acc <= p_first ? 24'(ProtocolUdp) : udp_total;
  end

  // records
  logic [BeatWidth-1:0] qty_beat;
  logic [2:0] qty_lane;
  logic [CountWidth-1:0] record_index;
  logic [SeqWidth-1:0] seq_q;
  logic [SlotWidth-1:0] slot_q;
  logic [31:0] opt_id_value;
  logic [7:0] side_value;
  logic [31:0] qty_value;
  logic any_record;
  logic issued;
  logic header_clean;
  logic record_hit;
  fault_t fault_acc;

  // the last header check reaches fault_acc two beats before the first quantity beat
  assign header_clean = fault_acc == '0 && !frame_init;

  // a record that ends in the last beat is not issued, because its frame always fails the length
  // check and its verdict would take the same cycle
  assign record_hit = p_valid && !p_last && p_beat == qty_beat && record_index < count_q
      && header_clean;

  // record byte 11 sits at the quantity lane of the newest beat
  always_comb begin
    opt_id_value = '0;
    side_value   = '0;
    qty_value    = '0;
    for (int l = 0; l < 8; l++) begin
      if (qty_lane == l[2:0]) begin
        opt_id_value = {window[l+5], window[l+6], window[l+7], window[l+8]};
        side_value   = window[l+9];
        qty_value    = {window[l+13], window[l+14], window[l+15], window[l+16]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vlan_q       <= 1'b0;
      count_q      <= '0;
      qty_beat     <= '0;
      qty_lane     <= '0;
      record_index <= '0;
    end else begin
      if (p_valid && p_first) vlan_q <= 1'b0;
      if (type_done) begin
        vlan_q       <= vlan_here;
        qty_beat     <= qty_pos[PosWidth-1:3];
        qty_lane     <= qty_pos[2:0];
        record_index <= '0;
      end else if (record_hit) begin
        qty_beat     <= qty_beat + RecordBeats;
        record_index <= record_index + 1'b1;
      end
      if (count_done) count_q <= count_value[CountWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (first_seq_done) seq_q <= first_seq_value;
    else if (record_hit) seq_q <= seq_q + 1'b1;
  end

  // records already issued by the frame in the port register
  assign issued = any_record && !p_first;

  always_ff @(posedge clk) begin
    if (!rst_n) any_record <= 1'b0;
    else if (p_valid) any_record <= issued || record_hit;
  end

  // verdict
  logic verdict_hit;
  logic length_ok;
  logic checksum_ok;
  btw_verdict_e verdict;

  assign verdict_hit = p_valid && p_last && issued;
  assign length_ok   = {8'h00, p_beat} == end_pos[16:3] && p_keep == 8'hff >> (3'd7 - end_pos[2:0]);
  assign checksum_ok = checksum_off || sum_verifies(udp_total);

  always_comb begin
    if (p_user) verdict = VRD_MAC_ERR;
    else if (!length_ok) verdict = VRD_LEN;
    else if (!checksum_ok) verdict = VRD_UDP_CSUM;
    else verdict = VRD_OK;
  end

  // late header checks, one cycle behind the beat
  logic d_valid;
  logic d_first;
  logic d_last;
  logic d_init;
  logic d_issued;
  fault_t d_fault;
  logic [17:0] d_ip_beat_sum;
  logic d_ip_end;
  logic d_port_done;
  logic d_session_done;
  logic [19:0] ip_acc;
  logic [19:0] ip_total;
  logic [NumSessions-1:0] match;
  logic [NumSessions-1:0] slot_mask;
  logic [NumSessions-1:0] lowest_match;
  logic [SlotWidth-1:0] lowest_slot;
  fault_t frame_fault;
  logic drop;

  always_ff @(posedge clk) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= p_valid;
    if (p_valid) begin
      d_first        <= p_first;
      d_last         <= p_last;
      d_init         <= frame_init;
      d_issued       <= issued;
      d_fault        <= fault_now;
      d_ip_beat_sum  <= vlan_here ? '0 : ip_beat_sum;
      d_ip_end       <= dst_addr_done;
      d_port_done    <= dst_port_done;
      d_session_done <= session_done;
    end
  end

  always_comb begin
    ip_total = (d_first ? '0 : ip_acc) + 20'(d_ip_beat_sum);
    match = addr_equal & port_equal;
    lowest_match = '0;
    lowest_slot = '0;
    for (int s = NumSessions - 1; s >= 0; s--) begin
      if (match[s]) begin
        lowest_match    = '0;
        lowest_match[s] = 1'b1;
        lowest_slot     = s[SlotWidth-1:0];
      end
    end
    frame_fault = d_first ? '0 : fault_acc;
    frame_fault = frame_fault | d_fault;
    frame_fault.ip_csum = frame_fault.ip_csum || (d_ip_end && !sum_verifies({4'h0, ip_total}));
    frame_fault.no_match = frame_fault.no_match || (d_port_done && match == '0);
    frame_fault.feed = frame_fault.feed || (d_session_done && (session_equal & slot_mask) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fault_acc <= '0;
    else if (d_valid) fault_acc <= frame_fault;
    if (d_valid) ip_acc <= ip_total;
    if (d_valid && d_port_done) begin
      slot_mask <= lowest_match;
      slot_q    <= lowest_slot;
    end
  end

  // a dropped frame is counted one cycle later than a verdict, once its late checks are in
  assign drop = d_valid && d_last && !d_issued;

  // tokens and counters
  logic [RxCounters-1:0] cnt_next;

  always_comb begin
    cnt_next = '0;
    cnt_next[CNT_RX_RECORDS] = record_hit;
    cnt_next[CNT_RX_FRAMES] = verdict_hit;
    cnt_next[CNT_RX_VRD_MAC_ERR] = verdict_hit && verdict == VRD_MAC_ERR;
    cnt_next[CNT_RX_VRD_LEN] = verdict_hit && verdict == VRD_LEN;
    cnt_next[CNT_RX_VRD_UDP_CSUM] = verdict_hit && verdict == VRD_UDP_CSUM;
    if (drop) begin
      if (d_init) cnt_next[CNT_RX_DROP_INIT] = 1'b1;
      else if (frame_fault.eth) cnt_next[CNT_RX_DROP_ETH] = 1'b1;
      else if (frame_fault.ip_hdr) cnt_next[CNT_RX_DROP_IP_HDR] = 1'b1;
      else if (frame_fault.ip_csum) cnt_next[CNT_RX_DROP_IP_CSUM] = 1'b1;
      else if (frame_fault.no_match) cnt_next[CNT_RX_DROP_NO_MATCH] = 1'b1;
      else if (frame_fault.feed) cnt_next[CNT_RX_DROP_FEED_HDR] = 1'b1;
      else cnt_next[CNT_RX_DROP_SHORT] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.rec_valid <= 1'b0;
      rec.vrd_valid <= 1'b0;
      rec.vrd       <= VRD_OK;
      cnt_inc       <= '0;
    end else begin
      rec.rec_valid <= record_hit;
      rec.vrd_valid <= verdict_hit;
      if (verdict_hit) rec.vrd <= verdict;
      cnt_inc <= cnt_next;
    end
  end

  always_ff @(posedge clk) begin
    if (record_hit) begin
      rec.rec.slot       <= slot_q;
      rec.rec.seq        <= seq_q;
      rec.rec.opt_id_raw <= opt_id_value;
      rec.rec.side_raw   <= side_value;
      rec.rec.qty_raw    <= qty_value;
    end
  end

endmodule
