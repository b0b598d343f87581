// splitmix64, so both simulators draw the same stimulus from one seed
class btw_tcp_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h3C6E_F372_FE94_F82B;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next64() % longint'(n));
  endfunction

  function int range(int low, int high);
    return low + int'(below(btw_tcp_tb_uint_t'(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return below(100) < btw_tcp_tb_uint_t'(percent);
  endfunction
endclass

// one message on s_msg, with its observed cycles and status
class btw_tcp_tb_msg;
  int           conn;
  byte unsigned data          [$];
  int           ending;
  bit           decide_commit      = 1'b1;
  int           decide_delay;
  int           gap_percent;
  int           grammar;
  int           abort_beats;
  bit           lone;
  bit           wait_ready;
  int           id;

  // filled in as the message moves
  longint       first_cycle        = -1;
  longint       last_cycle         = -1;
  longint       decision_cycle     = -1;
  bit           ready_always;
  bit           wire_idle;
  bit           window_open;
  bit           conn_takes;
  int unsigned  sent_end;
  bit           status_seen;
  int           outcome            = -1;
  int unsigned  seq;
  int           length;

  function int beats();
    if (lone) return 1;
    if (ending == EndAbort) return abort_beats + 1;
    return (data.size() + 7) / 8;
  endfunction
endclass

// an Ethernet, IPv4 and TCP frame, built by the testbench or parsed from the engine
class btw_tcp_tb_frame;
  byte unsigned data          [$];
  bit           mac_error;
  bit           from_venue;
  int           idle_before;
  int           conn               = -1;
  string        name;

  // parsed fields
  bit           has_tag;
  int           ip_offset;
  int           ip_total;
  int           tcp_offset;
  int           payload_offset;
  int           payload_length;
  int unsigned  src_ip;
  int unsigned  dst_ip;
  int           src_port;
  int           dst_port;
  int unsigned  seq;
  int unsigned  ack;
  int           flags;
  int           window;
  int           mss                = -1;
  int           verdict;

  function void put(longint unsigned value, int bytes);
    for (int i = bytes - 1; i >= 0; i--) data.push_back(byte'(value >> (8 * i)));
  endfunction

  function int unsigned field(int offset, int bytes);
    int unsigned value = 0;
    for (int i = 0; i < bytes; i++) value = (value << 8) | data[offset+i];
    return value;
  endfunction

  function int unsigned ones_sum(int start, int count, int unsigned sum);
    for (int i = 0; i < count; i += 2) begin
      sum += {data[start+i], (i + 1 < count) ? data[start+i+1] : 8'h00};
      sum = (sum & 32'hFFFF) + (sum >> 16);
    end
    return sum;
  endfunction

  function int unsigned tcp_sum(int unsigned src, int unsigned dst, int start, int count);
    int unsigned sum = 0;
    sum = ones_sum(start, count, sum);
    sum += src[31:16] + src[15:0] + dst[31:16] + dst[15:0] + 6 + count;
    while (sum >> 16) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // a segment from the venue: flags as in the TCP header, an MSS option when mss >= 0
  function void build(longint unsigned src_mac, longint unsigned dst_mac, bit tag_enable, int tci,
                      int unsigned source_ip, int unsigned dest_ip, int source_port,
                      int dest_port, int unsigned seq_number, int unsigned ack_number,
                      int tcp_flags, int win, byte unsigned payload[$], int mss_option = -1);
    int options = mss_option >= 0 ? 4 : 0;
    int total = 40 + options + payload.size();
    int unsigned sum;
    data.delete();
    put(dst_mac, 6);
    put(src_mac, 6);
    if (tag_enable) begin
      put(16'h8100, 2);
      put(tci, 2);
    end
    put(16'h0800, 2);
    ip_offset = data.size();
    put(16'h4500, 2);
    put(total, 2);
    put(32'h0000_4000, 4);
    put(16'h4006, 2);
    put(0, 2);
    put(source_ip, 4);
    put(dest_ip, 4);
    sum = ones_sum(ip_offset, 20, 0);
    data[ip_offset+10] = byte'(~sum >> 8);
    data[ip_offset+11] = byte'(~sum);
    tcp_offset = data.size();
    put(source_port, 2);
    put(dest_port, 2);
    put(seq_number, 4);
    put(ack_number, 4);
    put({4'(5 + options / 4), 4'h0, 2'b00, 6'(tcp_flags)}, 2);
    put(win, 2);
    put(0, 4);
    if (mss_option >= 0) put({16'h0204, 16'(mss_option)}, 4);
    foreach (payload[i]) data.push_back(payload[i]);
    sum = tcp_sum(source_ip, dest_ip, tcp_offset, total - 20);
    data[tcp_offset+16] = byte'(~sum >> 8);
    data[tcp_offset+17] = byte'(~sum);
    while (data.size() < 60) data.push_back(8'h00);
    void'(parse());
  endfunction

  // the fields, and the verdict that the engine must give the frame
  function bit parse();
    int ihl;
    int doff;
    verdict = VerdictGood;
    if (mac_error) verdict = VerdictMac;
    if (data.size() < 14) begin
      if (verdict == VerdictGood) verdict = VerdictIp;
      return 0;
    end
    has_tag = field(12, 2) == 16'h8100;
    ip_offset = has_tag ? 18 : 14;
    if (field(ip_offset - 2, 2) != 16'h0800 || data.size() < ip_offset + 20) begin
      if (verdict == VerdictGood) verdict = VerdictIp;
      return 0;
    end
    ihl = data[ip_offset] & 8'h0F;
    ip_total = field(ip_offset + 2, 2);
    src_ip = field(ip_offset + 12, 4);
    dst_ip = field(ip_offset + 16, 4);
    if (verdict == VerdictGood &&
        (data[ip_offset] != 8'h45 || ones_sum(ip_offset, 20, 0) != 16'hFFFF ||
         (field(ip_offset + 6, 2) & 16'h3FFF) != 0 || data[ip_offset+9] != 8'd6 ||
         ip_total < 40 || ip_offset + ip_total > data.size()))
      verdict = VerdictIp;
    if (ihl != 5 || ip_total < 40 || ip_offset + ip_total > data.size()) return 0;
    tcp_offset = ip_offset + 20;
    src_port = field(tcp_offset, 2);
    dst_port = field(tcp_offset + 2, 2);
    seq = field(tcp_offset + 4, 4);
    ack = field(tcp_offset + 8, 4);
    doff = data[tcp_offset+12] >> 4;
    flags = data[tcp_offset+13] & 8'h3F;
    window = field(tcp_offset + 14, 2);
    if (doff < 5 || 4 * doff > ip_total - 20) begin
      if (verdict == VerdictGood) verdict = VerdictTcp;
      return 0;
    end
    if (verdict == VerdictGood &&
        tcp_sum(src_ip, dst_ip, tcp_offset, ip_total - 20) != 16'hFFFF)
      verdict = VerdictTcp;
    payload_offset = tcp_offset + 4 * doff;
    payload_length = ip_total - 20 - 4 * doff;
    for (int i = tcp_offset + 20; i + 3 < payload_offset;) begin
      if (data[i] == 0) break;
      if (data[i] == 1) begin
        i++;
        continue;
      end
      if (data[i] == 2 && data[i+1] == 4) mss = field(i + 2, 2);
      i += data[i+1] < 2 ? 2 : data[i+1];
    end
    return 1;
  endfunction

  function btw_tcp_tb_frame copy();
    btw_tcp_tb_frame f = new();
    f.data = data;
    f.mac_error = mac_error;
    f.conn = conn;
    f.name = name;
    void'(f.parse());
    return f;
  endfunction

  // a bad TCP checksum, or the MAC error flag
  function void corrupt(bit by_mac);
    if (by_mac) mac_error = 1'b1;
    else data[tcp_offset+16] = ~data[tcp_offset+16];
    void'(parse());
  endfunction
endclass

// what the transmit sink saw of one frame
typedef struct {
  longint      start;
  longint      payload_end;
  longint      last_presented;
  longint      finish;
  bit          error;
  bit          parsed;
  int          conn;
  int unsigned seq;
  int          length;
  int          flags;
  int unsigned ack;
  int          beats;
} btw_tcp_tb_txframe_t;
