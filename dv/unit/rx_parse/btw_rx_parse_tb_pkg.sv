package btw_rx_parse_tb_pkg;
  // the package holds the testbench classes, whose members are read only from the testbench module
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  import btw_pkg::*;

  typedef byte unsigned byte_queue_t[$];

  // what a frame is built to show
  typedef enum int {
    FAULT_NONE,
    FAULT_ETH_TYPE,
    FAULT_INNER_TYPE,
    FAULT_VERSION,
    FAULT_IHL,
    FAULT_MORE_FRAGMENTS,
    FAULT_FRAGMENT_OFFSET,
    FAULT_PROTOCOL,
    FAULT_IP_CHECKSUM,
    FAULT_ADDRESS,
    FAULT_PORT,
    FAULT_ZERO_PORT,
    FAULT_SESSION,
    FAULT_COUNT_ZERO,
    FAULT_COUNT_HIGH,
    FAULT_UDP_LENGTH,
    FAULT_IP_LENGTH,
    FAULT_SHORT,
    FAULT_CUT,
    FAULT_PADDED,
    FAULT_UDP_CHECKSUM,
    FAULT_MAC_ERROR,
    FAULT_INIT,
    FAULT_KINDS
  } fault_e;

  // outcome of a whole frame, named by the counter it strobes (FRAMES alone for a good verdict)
  function automatic btw_rx_cnt_e intended_outcome(fault_e fault);
    case (fault)
      FAULT_ETH_TYPE, FAULT_INNER_TYPE: return CNT_RX_DROP_ETH;
      FAULT_VERSION, FAULT_IHL, FAULT_MORE_FRAGMENTS, FAULT_FRAGMENT_OFFSET, FAULT_PROTOCOL:
      return CNT_RX_DROP_IP_HDR;
      FAULT_IP_CHECKSUM: return CNT_RX_DROP_IP_CSUM;
      FAULT_ADDRESS, FAULT_PORT, FAULT_ZERO_PORT: return CNT_RX_DROP_NO_MATCH;
      FAULT_SESSION, FAULT_COUNT_ZERO, FAULT_COUNT_HIGH, FAULT_UDP_LENGTH, FAULT_IP_LENGTH:
      return CNT_RX_DROP_FEED_HDR;
      FAULT_SHORT: return CNT_RX_DROP_SHORT;
      FAULT_CUT, FAULT_PADDED: return CNT_RX_VRD_LEN;
      FAULT_UDP_CHECKSUM: return CNT_RX_VRD_UDP_CSUM;
      FAULT_MAC_ERROR: return CNT_RX_VRD_MAC_ERR;
      FAULT_INIT: return CNT_RX_DROP_INIT;
      default: return CNT_RX_FRAMES;
    endcase
  endfunction

  // rank of an outcome when a frame carries several faults
  function automatic int outcome_rank(btw_rx_cnt_e outcome);
    case (outcome)
      CNT_RX_DROP_INIT: return 0;
      CNT_RX_DROP_ETH: return 1;
      CNT_RX_DROP_IP_HDR: return 2;
      CNT_RX_DROP_IP_CSUM: return 3;
      CNT_RX_DROP_NO_MATCH: return 4;
      CNT_RX_DROP_FEED_HDR: return 5;
      CNT_RX_DROP_SHORT: return 6;
      CNT_RX_VRD_MAC_ERR: return 7;
      CNT_RX_VRD_LEN: return 8;
      CNT_RX_VRD_UDP_CSUM: return 9;
      default: return 10;
    endcase
  endfunction

  function automatic int unsigned random_byte();
    return $urandom_range(255, 0);
  endfunction

  function automatic logic [15:0] random16();
    return 16'($urandom());
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // big-endian reads and ones' complement arithmetic
  function automatic logic [63:0] read_be(input byte_queue_t data, input int first, input int size);
    logic [63:0] value = '0;
    for (int i = 0; i < size; i++) value = {value[55:0], 8'(data[first+i])};
    return value;
  endfunction

  function automatic int unsigned sum_words(input byte_queue_t data, input int first,
                                            input int size);
    int unsigned sum = 0;
    for (int i = 0; i < size; i += 2) begin
      sum += 32'({data[first+i], (i + 1 < size) ? data[first+i+1] : 8'h00});
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(input int unsigned sum);
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return 16'(sum);
  endfunction

  // receive configuration of one line as the host programs it
  class rx_config;
    logic [31:0] ip_addr [NumSessions];
    logic [15:0] udp_port[NumSessions];
    logic [31:0] sid     [NumSessions];

    // some slots share an address and port, and some have port zero
    function void scatter();
      for (int s = 0; s < NumSessions; s++) begin
        ip_addr[s]  = $urandom();
        udp_port[s] = ($urandom_range(5, 0) == 0) ? 16'h0000 : random16();
        sid[s]      = $urandom();
      end
      if ($urandom_range(1, 0) == 1) begin
        int a = $urandom_range(NumSessions - 2, 0);
        int b = $urandom_range(NumSessions - 1, a + 1);
        ip_addr[b]  = ip_addr[a];
        udp_port[b] = udp_port[a];
      end
      if (udp_port[0] == 0 && udp_port[1] == 0) udp_port[1] = 16'h2710;
    endfunction

    function rx_config copy();
      rx_config c = new();
      c.ip_addr  = ip_addr;
      c.udp_port = udp_port;
      c.sid      = sid;
      return c;
    endfunction

    function int lowest_match(logic [31:0] addr, logic [15:0] port);
      for (int s = 0; s < NumSessions; s++) begin
        if (udp_port[s] != 0 && udp_port[s] == port && ip_addr[s] == addr) return s;
      end
      return -1;
    endfunction

    function int random_live_slot();
      int s;
      do s = $urandom_range(NumSessions - 1, 0); while (udp_port[s] == 0);
      return s;
    endfunction

    function btw_rx_line_cfg_t as_port();
      btw_rx_line_cfg_t p;
      for (int s = 0; s < NumSessions; s++) begin
        p.ip_addr[s]  = ip_addr[s];
        p.udp_port[s] = udp_port[s];
      end
      return p;
    endfunction

    function logic [NumSessions-1:0][31:0] sid_port();
      logic [NumSessions-1:0][31:0] p;
      for (int s = 0; s < NumSessions; s++) p[s] = sid[s];
      return p;
    endfunction
  endclass

  // one received frame with its timing on the stream
  class rx_frame;
    rx_config cfg;
    fault_e faults[$];
    bit vlan;
    int records;
    int slot;
    logic [15:0] ether_type;
    logic [15:0] tci;
    logic [15:0] inner_type;
    logic [7:0] version_ihl;
    logic [15:0] ip_length;
    logic [15:0] fragment;
    logic [7:0] protocol;
    logic [31:0] src_addr;
    logic [31:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] udp_length;
    logic [31:0] session;
    logic [63:0] first_seq;
    logic [15:0] count_field;
    bit checksum_off;
    bit corrupt_ip_checksum;
    bit corrupt_udp;
    int pad;
    int cut;
    bit user;
    bit init;
    byte_queue_t data;

    // stream timing
    int gap;
    int bubble[$];
    bit scramble;
    int reset_beat;
    int reset_cycles;

    function new(rx_config c);
      cfg = c;
      vlan = $urandom_range(1, 0) == 1;
      records = $urandom_range(MaxRecords, 1);
      slot = c.random_live_slot();
      slot = c.lowest_match(c.ip_addr[slot], c.udp_port[slot]);
      ether_type = 16'h0800;
      tci = random16();
      inner_type = 16'h0800;
      version_ihl = 8'h45;
      fragment = ($urandom_range(1, 0) == 1) ? 16'h4000 : 16'h0000;
      protocol = 8'd17;
      src_addr = $urandom();
      dst_addr = c.ip_addr[slot];
      src_port = random16();
      dst_port = c.udp_port[slot];
      session = c.sid[slot];
      first_seq = random64();
      checksum_off = $urandom_range(7, 0) == 0;
      pad = 0;
      cut = -1;
      gap = 0;
      reset_beat = -1;
      reset_cycles = 0;
      set_records(records);
    endfunction

    function void set_records(int n);
      records = n;
      count_field = 16'(n);
      udp_length = 16'(8 + FeedHeaderBytes + RecordBytes * n);
      ip_length = udp_length + 16'd20;
    endfunction

    function int header_end();
      return 58 + (vlan ? 4 : 0);
    endfunction

    function int full_length();
      return header_end() + RecordBytes * records;
    endfunction

    function void add_fault(fault_e f);
      faults.push_back(f);
      case (f)
        FAULT_ETH_TYPE: begin
          vlan = 0;
          do ether_type = random16(); while (ether_type == 16'h0800 || ether_type == 16'h8100);
        end
        FAULT_INNER_TYPE: begin
          vlan = 1;
          do inner_type = random16(); while (inner_type == 16'h0800);
          if ($urandom_range(2, 0) == 0) inner_type = 16'h8100;
        end
        FAULT_VERSION: version_ihl = {4'($urandom_range(15, 5)), 4'h5};
        FAULT_IHL: version_ihl = {4'h4, 4'($urandom_range(15, 6))};
        FAULT_MORE_FRAGMENTS: fragment |= 16'h2000;
        FAULT_FRAGMENT_OFFSET: fragment |= 16'($urandom_range(16'h1fff, 1));
        FAULT_PROTOCOL: protocol = 8'($urandom_range(255, 18));
        FAULT_IP_CHECKSUM: corrupt_ip_checksum = 1;
        FAULT_ADDRESS: do dst_addr = $urandom(); while (cfg.lowest_match(dst_addr, dst_port) >= 0);
        FAULT_PORT: do dst_port = random16(); while (cfg.lowest_match(dst_addr, dst_port) >= 0);
        FAULT_ZERO_PORT: dst_port = 16'h0000;
        FAULT_SESSION: session = ~session ^ ($urandom() & 32'h0000_00ff);
        FAULT_COUNT_ZERO: count_field = 16'h0000;
        FAULT_COUNT_HIGH: count_field = 16'($urandom_range(65535, MaxRecords + 1));
        FAULT_UDP_LENGTH: begin
          udp_length = udp_length +
              16'(($urandom_range(1, 0) == 1) ? 2 * $urandom_range(16, 1) : 32);
          ip_length = udp_length + 16'd20;
        end
        FAULT_IP_LENGTH: ip_length = ip_length + 16'($urandom_range(40, 1));
        FAULT_SHORT: cut = $urandom_range(header_end() + 11, 1);
        FAULT_CUT: cut = $urandom_range(full_length() - 1, 8 * ((header_end() + 11) / 8 + 1) + 1);
        FAULT_PADDED: pad = $urandom_range(40, 1);
        FAULT_UDP_CHECKSUM: begin
          checksum_off = 0;
          corrupt_udp  = 1;
        end
        FAULT_MAC_ERROR: user = 1;
        FAULT_INIT: init = 1;
        default: ;
      endcase
    endfunction

    function btw_rx_cnt_e intent();
      btw_rx_cnt_e outcome = CNT_RX_FRAMES;
      foreach (faults[i]) begin
        btw_rx_cnt_e o = intended_outcome(faults[i]);
        if (outcome_rank(o) < outcome_rank(outcome)) outcome = o;
      end
      return outcome;
    endfunction

    local function void put(logic [31:0] value, int size);
      for (int i = size - 1; i >= 0; i--) data.push_back(8'(value >> (8 * i)));
    endfunction

    function void build();
      int ip_start;
      int udp_start;
      int unsigned sum;
      logic [15:0] check;
      data.delete();
      for (int i = 0; i < 12; i++) data.push_back(8'(random_byte()));
      if (vlan) begin
        put(32'h8100, 2);
        put(32'(tci), 2);
        put(32'(inner_type), 2);
      end else begin
        put(32'(ether_type), 2);
      end

      ip_start = data.size();
      put(32'(version_ihl), 1);
      put(random_byte(), 1);
      put(32'(ip_length), 2);
      put(32'(random16()), 2);
      put(32'(fragment), 2);
      put(random_byte(), 1);
      put(32'(protocol), 1);
      put(0, 2);
      put(src_addr, 4);
      put(dst_addr, 4);
      check = ~fold(sum_words(data, ip_start, 20));
      if (corrupt_ip_checksum) check ^= 16'($urandom_range(16'hfffe, 1));
      data[ip_start+10] = check[15:8];
      data[ip_start+11] = check[7:0];

      udp_start = data.size();
      put(32'(src_port), 2);
      put(32'(dst_port), 2);
      put(32'(udp_length), 2);
      put(0, 2);
      put(session, 4);
      put(first_seq[63:32], 4);
      put(first_seq[31:0], 4);
      put(32'(count_field), 2);
      put(32'(random16()), 2);
      for (int r = 0; r < records; r++) begin
        int unsigned option = ($urandom_range(3, 0) == 0) ? $urandom() : $urandom_range(16383, 0);
        put(option, 4);
        put($urandom_range(3, 0) == 0 ? random_byte() : $urandom_range(1, 0), 1);
        put($urandom(), 3);
        put(($urandom_range(3, 0) == 0) ? $urandom() : $urandom_range(524287, 1), 4);
        for (int i = 12; i < RecordBytes; i++) put(random_byte(), 1);
      end

      sum = sum_words(data, ip_start + 12, 8) + 32'd17 + 32'(udp_length) +
          sum_words(data, udp_start, data.size() - udp_start);
      check = ~fold(sum);
      if (check == 16'h0000) check = 16'hffff;
      if (checksum_off) check = 16'h0000;
      data[udp_start+6] = check[15:8];
      data[udp_start+7] = check[7:0];
      if (corrupt_udp) begin
        int at = $urandom_range(data.size() - 1, udp_start + 24);
        data[at] ^= 8'(1 << $urandom_range(7, 0));
      end

      for (int i = 0; i < pad; i++) data.push_back(8'(random_byte()));
      if (cut >= 0 && cut < data.size()) data = data[0:cut-1];
    endfunction

    function int beats();
      return (data.size() + 7) / 8;
    endfunction

    function void beat(int k, output logic [63:0] word, output logic [7:0] keep);
      word = '0;
      keep = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * k + i < data.size()) begin
          word[8*i+:8] = data[8*k+i];
          keep[i] = 1'b1;
        end else begin
          word[8*i+:8] = 8'(random_byte());
        end
      end
    endfunction
  endclass

  // one entry of the stimulus queue
  typedef enum int {
    ITEM_FRAME,
    ITEM_IDLE,
    ITEM_RESET
  } item_kind_e;

  class rx_item;
    item_kind_e kind;
    rx_frame frame;
    int cycles;

    function new(item_kind_e k, rx_frame f = null, int n = 0);
      kind   = k;
      frame  = f;
      cycles = n;
    endfunction
  endclass

  // state of a frame header as far as it has arrived
  typedef enum int {
    HDR_PENDING,
    HDR_FAULT,
    HDR_OK
  } header_state_e;

  typedef struct {
    header_state_e state;
    btw_rx_cnt_e   reason;
    int            offset;
    int            slot;
    int            count;
    int            ip_length;
    logic [63:0]   first_seq;
  } header_t;

  // reference model: header checks in frame byte order, on the bytes received so far
  function automatic header_t parse_header(input byte_queue_t data, input rx_config cfg);
    header_t h;
    int n = data.size();
    int s;
    logic [63:0] ether_type;
    h.state = HDR_PENDING;
    h.reason = CNT_RX_FRAMES;
    h.offset = 0;
    h.slot = -1;
    h.count = 0;
    h.ip_length = 0;
    h.first_seq = '0;
    if (n < 14) return h;
    ether_type = read_be(data, 12, 2);
    if (ether_type == 64'h8100) begin
      if (n < 18) return h;
      if (read_be(data, 16, 2) != 64'h0800) begin
        h.state  = HDR_FAULT;
        h.reason = CNT_RX_DROP_ETH;
        return h;
      end
      s = 4;
    end else if (ether_type == 64'h0800) begin
      s = 0;
    end else begin
      h.state  = HDR_FAULT;
      h.reason = CNT_RX_DROP_ETH;
      return h;
    end
    h.offset = s;

    h.state  = HDR_FAULT;
    h.reason = CNT_RX_DROP_IP_HDR;
    if (n < 15 + s) h.state = HDR_PENDING;
    else if (data[14+s] != 8'h45) return h;
    else if (n < 22 + s) h.state = HDR_PENDING;
    else if ((read_be(data, 20 + s, 2) & 64'h3fff) != 0) return h;
    else if (n < 24 + s) h.state = HDR_PENDING;
    else if (data[23+s] != 8'd17) return h;
    if (h.state == HDR_PENDING) return h;

    h.reason = CNT_RX_DROP_IP_CSUM;
    if (n < 34 + s) begin
      h.state = HDR_PENDING;
      return h;
    end
    if (fold(sum_words(data, 14 + s, 20)) != 16'hffff) return h;

    h.reason = CNT_RX_DROP_NO_MATCH;
    if (n < 38 + s) begin
      h.state = HDR_PENDING;
      return h;
    end
    h.slot = cfg.lowest_match(32'(read_be(data, 30 + s, 4)), 16'(read_be(data, 36 + s, 2)));
    if (h.slot < 0) return h;

    h.reason = CNT_RX_DROP_FEED_HDR;
    h.ip_length = int'(read_be(data, 16 + s, 2));
    if (n < 40 + s) h.state = HDR_PENDING;
    else if (h.ip_length != 20 + int'(read_be(data, 38 + s, 2))) return h;
    else if (n < 46 + s) h.state = HDR_PENDING;
    else if (32'(read_be(data, 42 + s, 4)) != cfg.sid[h.slot]) return h;
    else if (n < 56 + s) h.state = HDR_PENDING;
    if (h.state == HDR_PENDING) return h;
    h.count = int'(read_be(data, 54 + s, 2));
    if (h.count < 1 || h.count > MaxRecords) return h;
    if (int'(read_be(data, 38 + s, 2)) != 8 + FeedHeaderBytes + RecordBytes * h.count) return h;

    h.state = HDR_OK;
    h.reason = CNT_RX_FRAMES;
    h.first_seq = read_be(data, 46 + s, 8);
    return h;
  endfunction

  function automatic btw_verdict_e frame_verdict(input byte_queue_t data, input header_t h,
                                                 input bit user);
    int s = h.offset;
    int n = data.size();
    int unsigned sum;
    if (user) return VRD_MAC_ERR;
    if (n != 14 + s + h.ip_length) return VRD_LEN;
    if (read_be(data, 40 + s, 2) == 0) return VRD_OK;
    sum = sum_words(data, 26 + s, 8) + 32'd17 + 32'(read_be(data, 38 + s, 2)) +
        sum_words(data, 34 + s, n - 34 - s);
    return fold(sum) == 16'hffff ? VRD_OK : VRD_UDP_CSUM;
  endfunction

  function automatic btw_rec_tok_t record_token(input byte_queue_t data, input header_t h,
                                                input int index);
    btw_rec_tok_t t;
    int base = 58 + h.offset + RecordBytes * index;
    t.slot = SlotWidth'(h.slot);
    t.seq = h.first_seq + 64'(index);
    t.opt_id_raw = 32'(read_be(data, base, 4));
    t.side_raw = data[base+4];
    t.qty_raw = 32'(read_be(data, base + 8, 4));
    return t;
  endfunction

  // byte index of the last quantity byte of a record
  function automatic int quantity_end(header_t h, int index);
    return 58 + h.offset + RecordBytes * index + 11;
  endfunction

  // whole-frame outcome, used to confirm that a built frame shows what it was built for
  function automatic btw_rx_cnt_e frame_outcome(input byte_queue_t data, input rx_config cfg,
                                                input bit user, input bit init);
    header_t h;
    int issued = 0;
    int last_beat = (data.size() - 1) / 8;
    if (init) return CNT_RX_DROP_INIT;
    h = parse_header(data, cfg);
    if (h.state == HDR_FAULT) return h.reason;
    if (h.state == HDR_OK) begin
      for (int i = 0; i < h.count; i++) begin
        int e = quantity_end(h, i);
        if (e < data.size() && e / 8 != last_beat) issued++;
      end
    end
    if (issued == 0) return CNT_RX_DROP_SHORT;
    case (frame_verdict(
        data, h, user
    ))
      VRD_MAC_ERR: return CNT_RX_VRD_MAC_ERR;
      VRD_LEN: return CNT_RX_VRD_LEN;
      VRD_UDP_CSUM: return CNT_RX_VRD_UDP_CSUM;
      default: return CNT_RX_FRAMES;
    endcase
  endfunction

  // expected outputs by cycle
  class rx_scoreboard;
    btw_rec_tok_t record_at[longint];
    btw_verdict_e verdict_at[longint];
    logic [RxCounters-1:0] counters_at[longint];
    int passed;
    int failed;
    int outcomes[RxCounters];
    int errors_shown;

    function void error(string text);
      failed++;
      if (errors_shown < 20) $display("ERROR: %s", text);
      errors_shown++;
    endfunction

    function void pass();
      passed++;
    endfunction

    function void expect_record(longint cycle, btw_rec_tok_t token);
      if (record_at.exists(cycle)) error($sformatf("two records expected in cycle %0d", cycle));
      record_at[cycle] = token;
      expect_counter(cycle, CNT_RX_RECORDS);
    endfunction

    function void expect_verdict(longint cycle, btw_verdict_e verdict);
      if (verdict_at.exists(cycle)) error($sformatf("two verdicts expected in cycle %0d", cycle));
      verdict_at[cycle] = verdict;
      expect_counter(cycle, CNT_RX_FRAMES);
      case (verdict)
        VRD_MAC_ERR: expect_counter(cycle, CNT_RX_VRD_MAC_ERR);
        VRD_LEN: expect_counter(cycle, CNT_RX_VRD_LEN);
        VRD_UDP_CSUM: expect_counter(cycle, CNT_RX_VRD_UDP_CSUM);
        default: ;
      endcase
    endfunction

    function void expect_counter(longint cycle, btw_rx_cnt_e index);
      if (!counters_at.exists(cycle)) counters_at[cycle] = '0;
      if (counters_at[cycle][index])
        error($sformatf("counter %0d twice in cycle %0d", index, cycle));
      counters_at[cycle][index] = 1'b1;
    endfunction

    // a reset sampled at the start of this cycle discards everything still due
    function void cancel_from(longint cycle);
      longint late[$];
      foreach (record_at[key]) if (key >= cycle) late.push_back(key);
      foreach (late[i]) record_at.delete(late[i]);
      late.delete();
      foreach (verdict_at[key]) if (key >= cycle) late.push_back(key);
      foreach (late[i]) verdict_at.delete(late[i]);
      late.delete();
      foreach (counters_at[key]) if (key >= cycle) late.push_back(key);
      foreach (late[i]) counters_at.delete(late[i]);
    endfunction

    function void check(longint cycle, logic rec_valid, btw_rec_tok_t rec, logic vrd_valid,
                        btw_verdict_e vrd, logic [RxCounters-1:0] counters);
      logic [RxCounters-1:0] want = counters_at.exists(cycle) ? counters_at[cycle] : '0;
      if (record_at.exists(cycle)) begin
        if (rec_valid !== 1'b1) error($sformatf("cycle %0d: record missing", cycle));
        else if (rec !== record_at[cycle])
          error($sformatf("cycle %0d: record %h, expected %h", cycle, rec, record_at[cycle]));
        else pass();
        record_at.delete(cycle);
      end else if (rec_valid !== 1'b0) begin
        error($sformatf("cycle %0d: unexpected record %h", cycle, rec));
      end
      if (verdict_at.exists(cycle)) begin
        if (vrd_valid !== 1'b1) error($sformatf("cycle %0d: verdict missing", cycle));
        else if (vrd !== verdict_at[cycle])
          error($sformatf(
                "cycle %0d: verdict %s, expected %s", cycle, vrd.name(), verdict_at[cycle].name()));
        else pass();
        verdict_at.delete(cycle);
      end else if (vrd_valid !== 1'b0) begin
        error($sformatf("cycle %0d: unexpected verdict %s", cycle, vrd.name()));
      end
      if (counters !== want) begin
        error($sformatf("cycle %0d: counters %b, expected %b", cycle, counters, want));
      end else if (want != '0) begin
        pass();
        for (int i = 0; i < RxCounters; i++) if (want[i]) outcomes[i]++;
      end
      if (counters_at.exists(cycle)) counters_at.delete(cycle);
    endfunction

    function int pending();
      return record_at.num() + verdict_at.num() + counters_at.num();
    endfunction
  endclass

  // reference model of the receive parser, fed with every beat the parser accepts
  class rx_model;
    rx_scoreboard board;
    bit hunting;
    bit in_frame;
    byte_queue_t data;
    rx_config frame_cfg;
    bit frame_init;
    int beat_index;
    int issued;

    function new(rx_scoreboard b);
      board = b;
      reset();
    endfunction

    function void reset();
      hunting  = 1;
      in_frame = 0;
    endfunction

    // a cycle without a beat, or a tlast beat that was not accepted, ends the hunt
    function void boundary_seen();
      hunting = 0;
    endfunction

    function void beat(longint cycle, logic [63:0] word, logic [7:0] keep, bit last, bit user,
                       rx_config cfg, bit init);
      header_t h;
      if (hunting) begin
        if (last) hunting = 0;
        return;
      end
      if (!in_frame) begin
        in_frame = 1;
        data.delete();
        frame_cfg = cfg.copy();
        frame_init = init;
        beat_index = 0;
        issued = 0;
      end
      for (int i = 0; i < 8; i++) if (keep[i]) data.push_back(word[8*i+:8]);
      h = parse_header(data, frame_cfg);

      if (!frame_init && h.state == HDR_OK && !last) begin
        for (int i = 0; i < h.count; i++) begin
          if (quantity_end(h, i) / 8 == beat_index) begin
            board.expect_record(cycle + 2, record_token(data, h, i));
            issued++;
          end
        end
      end

      if (last) begin
        if (issued > 0) begin
          board.expect_verdict(cycle + 2, frame_verdict(data, h, user));
        end else if (frame_init) begin
          board.expect_counter(cycle + 3, CNT_RX_DROP_INIT);
        end else if (h.state == HDR_FAULT) begin
          board.expect_counter(cycle + 3, h.reason);
        end else begin
          board.expect_counter(cycle + 3, CNT_RX_DROP_SHORT);
        end
        in_frame = 0;
      end
      beat_index++;
    endfunction
  endclass

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

endpackage
