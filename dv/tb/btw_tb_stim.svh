// splitmix64, so both simulators draw the same stimulus from one seed
class btw_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h6A09E667F3BCC909;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next64() % longint'(n));
  endfunction

  function int range(int low, int high);
    return low + int'(below(btw_tb_uint_t'(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return below(100) < btw_tb_uint_t'(percent);
  endfunction
endclass

typedef struct {
  int unsigned opt;
  int unsigned side;
  int unsigned qty;
} btw_tb_record_t;

class btw_tb_frame;
  byte unsigned data          [$];
  bit           mac_error;
  int           udp_offset;
  int           idle_before;
  int           pause_at           = -1;
  int           pause_cycles;
  int           expect_outcome     = -1;
  string        name;

  function void put(longint unsigned value, int bytes);
    for (int i = bytes - 1; i >= 0; i--) data.push_back(byte'(value >> (8 * i)));
  endfunction

  function int unsigned ones_sum(int start, int count, int unsigned sum);
    for (int i = 0; i < count; i += 2) begin
      sum += {data[start+i], (i + 1 < count) ? data[start+i+1] : 8'h00};
      sum = (sum & 32'hFFFF) + (sum >> 16);
    end
    return sum;
  endfunction

  // ethernet, optional tag, ipv4 and udp around a feed datagram
  function void build(bit vlan, int unsigned dst_ip, int unsigned port, int unsigned session,
                      longint unsigned seq, btw_tb_record_t records[$], bit udp_csum = 1);
    int unsigned sum;
    int ip;
    int udp;
    int udp_len;

    udp_len = 24 + 32 * records.size();
    data.delete();
    put(48'h02_00_5E_00_01_01, 6);
    put(48'h02_00_5E_00_02_02, 6);
    if (vlan) begin
      put(16'h8100, 2);
      put(16'h0064, 2);
    end
    put(16'h0800, 2);

    ip = data.size();
    put(8'h45, 1);
    put(0, 1);
    put(20 + udp_len, 2);
    put(seq & 16'hFFFF, 2);
    put(16'h4000, 2);
    put(64, 1);
    put(17, 1);
    put(0, 2);
    put(32'h0A00_0002, 4);
    put(dst_ip, 4);
    sum = ones_sum(ip, 20, 0);
    data[ip+10] = byte'(~sum >> 8);
    data[ip+11] = byte'(~sum);

    udp = data.size();
    udp_offset = udp;
    put(40000, 2);
    put(port, 2);
    put(udp_len, 2);
    put(0, 2);
    put(session, 4);
    put(seq, 8);
    put(records.size(), 2);
    put(0, 2);
    foreach (records[r]) begin
      put(records[r].opt, 4);
      put(records[r].side, 1);
      put(0, 3);
      put(records[r].qty, 4);
      put(64'h0, 8);
      put(64'h0, 8);
      put(r, 4);
    end

    if (udp_csum) begin
      sum = ones_sum(ip + 12, 8, 0);
      sum += 17 + udp_len;
      sum = ones_sum(udp, udp_len, sum);
      sum = ~sum & 32'hFFFF;
      if (sum == 0) sum = 32'hFFFF;
      data[udp+6] = byte'(sum >> 8);
      data[udp+7] = byte'(sum);
    end
  endfunction

  // flips a reserved record byte, so only the udp checksum sees it
  function void corrupt_payload();
    data[data.size()-1] ^= 8'h5A;
  endfunction

  function void truncate(int bytes);
    repeat (bytes) void'(data.pop_back());
  endfunction

  function void extend(int bytes);
    repeat (bytes) data.push_back(8'hA5);
  endfunction

  function btw_tb_frame copy();
    btw_tb_frame c = new();
    c.data = data;
    c.mac_error = mac_error;
    c.udp_offset = udp_offset;
    c.idle_before = idle_before;
    c.pause_at = pause_at;
    c.pause_cycles = pause_cycles;
    c.expect_outcome = expect_outcome;
    c.name = name;
    return c;
  endfunction
endclass

// directed frame sets: a pcap and its manifest (line, mac error flag, expected outcome, name)
class btw_tb_pcap;
  btw_tb_frame frames[$];
  int          lines [$];

  static function int outcome_code(string name);
    case (name)
      "ok": return BTW_RX_OK;
      "mac_err": return BTW_RX_MAC_ERR;
      "udp_csum": return BTW_RX_UDP_CSUM;
      "len": return BTW_RX_LEN;
      "drop_eth": return BTW_RX_DROP_ETH;
      "drop_ip_hdr": return BTW_RX_DROP_IP_HDR;
      "drop_ip_csum": return BTW_RX_DROP_IP_CSUM;
      "drop_no_match": return BTW_RX_DROP_NO_MATCH;
      "drop_feed_hdr": return BTW_RX_DROP_FEED_HDR;
      "drop_short": return BTW_RX_DROP_SHORT;
      default: return -1;
    endcase
  endfunction

  static function int unsigned le32(int fd);
    int unsigned value = 0;
    for (int i = 0; i < 4; i++) value |= btw_tb_uint_t'($fgetc(fd) & 8'hFF) << (8 * i);
    return value;
  endfunction

  // returns the number of frames, or -1 when the files are missing or disagree
  function int load(string pcap_path, string manifest_path);
    int fd;
    int unsigned magic;
    int unsigned length;
    int code;
    string text;
    string line_name;
    string outcome_name;
    string frame_name;
    int mac_error;
    int index = 0;

    frames.delete();
    lines.delete();
    fd = $fopen(pcap_path, "rb");
    if (fd == 0) return -1;
    magic = le32(fd);
    if (magic != 32'hA1B2C3D4) begin
      $fclose(fd);
      return -1;
    end
    repeat (5) void'(le32(fd));
    forever begin
      btw_tb_frame f;
      void'(le32(fd));
      if ($feof(fd)) break;
      void'(le32(fd));
      length = le32(fd);
      void'(le32(fd));
      f = new();
      for (int i = 0; i < int'(length); i++) f.data.push_back(byte'($fgetc(fd)));
      frames.push_back(f);
    end
    $fclose(fd);

    fd = $fopen(manifest_path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if ($sscanf(text, "%s %d %s %s", line_name, mac_error, outcome_name, frame_name) != 4)
        continue;
      if (index >= frames.size()) begin
        $fclose(fd);
        return -1;
      end
      code = outcome_code(outcome_name);
      if (code < 0) begin
        $fclose(fd);
        return -1;
      end
      lines.push_back(line_name == "B" ? 1 : 0);
      frames[index].mac_error = mac_error != 0;
      frames[index].expect_outcome = code;
      frames[index].name = frame_name;
      index++;
    end
    $fclose(fd);
    if (index != frames.size()) return -1;
    return index;
  endfunction
endclass
