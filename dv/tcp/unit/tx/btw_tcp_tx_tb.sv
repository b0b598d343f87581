module btw_tcp_tx_tb;
  import btw_tcp_pkg::*;

  localparam longint Timeout = 400_000;
  localparam int KindData = 0;
  localparam int KindCtl = 1;
  localparam int KindAck = 2;

  logic clk;
  logic rst_n = 1'b0;

  logic [DataWidth-1:0] mac_tx_tdata;
  logic [KeepWidth-1:0] mac_tx_tkeep;
  logic mac_tx_tvalid;
  logic mac_tx_tready;
  logic mac_tx_tlast;
  logic mac_tx_tuser;
  btw_tcp_count_t count;

  btw_tcp_view_if view ();
  btw_tcp_slot_if slot_msg ();
  btw_tcp_slot_if slot_resend ();
  btw_tcp_ctl_if ctl ();

  btw_tcp_tx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_tx_tdata (mac_tx_tdata),
      .mac_tx_tkeep (mac_tx_tkeep),
      .mac_tx_tvalid(mac_tx_tvalid),
      .mac_tx_tready(mac_tx_tready),
      .mac_tx_tlast (mac_tx_tlast),
      .mac_tx_tuser (mac_tx_tuser),
      .view         (view.tx),
      .slot_msg     (slot_msg.tx),
      .slot_resend  (slot_resend.tx),
      .ctl          (ctl.tx),
      .count        (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ------------------------------------------------------------------
  // connection side, driven by the bench

  btw_tcp_conn_cfg_t [NumConns-1:0] cfg;
  btw_tcp_state_e [NumConns-1:0] state;
  logic [NumConns-1:0] takes;
  logic [NumConns-1:0][SeqWidth-1:0] una;
  logic [NumConns-1:0][WindowWidth-1:0] snd_wnd;
  logic [NumConns-1:0][SeqWidth-1:0] rcv_nxt;
  logic [NumConns-1:0][3:0] ack_req;
  logic open_valid;
  logic [ConnWidth-1:0] open_conn;
  logic [FrameLenWidth-1:0] max_frame;

  assign view.cfg = cfg;
  assign view.state = state;
  assign view.takes = takes;
  assign view.una = una;
  assign view.snd_wnd = snd_wnd;
  assign view.rcv_nxt = rcv_nxt;
  assign view.ack_req = ack_req;
  assign view.open_valid = open_valid;
  assign view.open_conn = open_conn;
  assign view.max_frame = max_frame;
  assign view.tick = 1'b0;
  assign view.nxt = '0;
  assign view.spec = '0;
  assign view.mss = '0;
  assign view.retries = '0;
  assign view.estab_valid = 1'b0;
  assign view.estab_conn = '0;

  // writers: a claim is taken combinationally from the offer, as the real writers do
  logic msg_want;
  logic resend_want;
  btw_tcp_slot_kind_e resend_kind;
  logic [ConnWidth-1:0] msg_claim_conn;
  logic [SeqWidth-1:0] msg_claim_seq;
  logic [ConnWidth-1:0] resend_claim_conn;
  logic [SeqWidth-1:0] resend_claim_seq;
  logic [MsgLenWidth-1:0] resend_claim_length;

  assign slot_msg.claim = msg_want && slot_msg.offer;
  assign slot_msg.claim_kind = SlotMessage;
  assign slot_msg.claim_conn = msg_claim_conn;
  assign slot_msg.claim_seq = msg_claim_seq;
  assign slot_msg.claim_length = '0;
  assign slot_resend.claim = resend_want && slot_resend.offer;
  assign slot_resend.claim_kind = resend_kind;
  assign slot_resend.claim_conn = resend_claim_conn;
  assign slot_resend.claim_seq = resend_claim_seq;
  assign slot_resend.claim_length = resend_claim_length;
  assign slot_resend.decide = 1'b0;
  assign slot_resend.decide_slot = '0;
  assign slot_resend.decide_commit = 1'b0;
  assign slot_resend.done_held = 1'b0;

  // ------------------------------------------------------------------
  // reference state, kept from the bench's own events

  class item_t;
    int id;
    int conn;
    int unsigned seq;
    int length;
    btw_tcp_slot_kind_e kind;
    int slot;
    bit resolved;
    bit held;
    bit undecided;
    bit aborted;
    bit error_ended;
    bit started;
    bit abort_deferred;
    bit ready;
    longint done_cycle;
    logic [7:0] bytes[$];
  endclass

  item_t data_queue[NumConns][$];
  item_t msg_item;
  item_t resend_item;
  item_t held_item;

  logic [7:0] stream[longint unsigned];
  int unsigned m_sch[NumConns];
  int unsigned m_max[NumConns];
  int unsigned m_nxt[NumConns];
  bit m_fin[NumConns];
  int unsigned m_iss[NumConns];

  typedef struct {
    btw_tcp_ctl_e kind;
    int conn;
    int unsigned seq;
  } ctl_req_t;

  ctl_req_t ctl_expect[$];
  ctl_req_t ctl_drive[$];

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int next_id = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic longint unsigned key(input int conn, input int unsigned seq);
    return {32'(conn), seq};
  endfunction

  // independent ones' complement arithmetic
  function automatic int unsigned csum_add(input int unsigned sum, input logic [15:0] word);
    int unsigned s;
    s = sum + 32'(word);
    return (s & 32'hffff) + (s >> 16);
  endfunction

  function automatic int unsigned csum_bytes(input int unsigned sum, input logic [7:0] b[$]);
    int unsigned s;
    s = sum;
    for (int i = 0; i < b.size(); i += 2) begin
      s = csum_add(s, {b[i], (i + 1 < b.size()) ? b[i+1] : 8'h00});
    end
    return s;
  endfunction

  // ------------------------------------------------------------------
  // stimulus knobs and figures

  int ready_percent = 100;
  bit msg_enable = 1'b0;
  bit resend_enable = 1'b0;
  bit ctl_enable = 1'b0;
  bit ack_enable = 1'b0;
  int msg_min = 1;
  int msg_max = 512;
  int held_percent = 0;
  int drop_percent = 0;
  int decide_max = 40;
  int msg_conn_mask = 255;
  int msg_gap_percent = 0;

  int fig_done_to_first = 0;
  int fig_done_samples = 0;
  int fig_decide_to_last = 0;
  int fig_decide_samples = 0;
  int fig_gap = 0;
  int fig_gap_samples = 0;
  int back_to_back_gap = 0;
  int fig_resend_wait = 0;
  int fig_resend_done_to_first = 0;
  int fig_kind_wait = 0;
  int fig_data_wait = 0;
  int fig_ctl_wait = 0;
  int frames_good = 0;
  int frames_error = 0;
  int frames_stretched = 0;
  int frames_data = 0;
  int frames_ctl = 0;
  int frames_ack = 0;
  int frames_retrans = 0;
  int count_frames = 0;
  int count_error = 0;
  int count_retrans = 0;
  int count_ctl = 0;
  int held_aborted_unsent = 0;
  int held_aborted_wire = 0;

  typedef enum int {
    MsgIdle,
    MsgClaim,
    MsgWrite,
    MsgDone,
    MsgUndecided
  } msg_phase_e;

  typedef enum int {
    ResendIdle,
    ResendClaim,
    ResendWrite,
    ResendDone
  } resend_phase_e;

  item_t frame_item;
  int frame_conn;
  bit frame_classified;
  item_t timed_item;
  bit stretch_timed = 1'b0;
  longint stretch_decide_cycle;
  msg_phase_e msg_phase = MsgIdle;
  int msg_beat;
  int msg_decide_wait;
  bit msg_drop_it;
  bit msg_commit_it;
  int msg_force_conn = -1;
  int msg_force_length = 0;
  int msg_force_held = -1;
  int msg_force_decide = -1;
  int msg_force_commit = -1;
  int msgs_left = 0;
  int msg_slot;
  bit msg_timed = 1'b0;
  resend_phase_e resend_phase = ResendIdle;
  int resend_beat;
  int resend_slot;
  bit resend_drop_it;
  longint resend_ask_cycle;
  int resend_drop_percent = 0;
  int resend_force_conn = -1;
  int unsigned sch_before_claims[NumConns];
  logic [NumConns-1:0][SeqWidth-1:0] una_prev;
  logic [NumConns-1:0][WindowWidth-1:0] wnd_prev;
  bit stale_conn[NumConns];
  int open_request = -1;
  bit ctl_sent_expected_q = 1'b0;
  bit ack_ambiguous = 1'b0;
  bit ack_ambiguous_q = 1'b0;
  int ack_ambiguous_conn;
  int ctl_sent_conn_q;
  bit check_pointers = 1'b0;
  int unsigned sch_expect[NumConns];
  int unsigned max_expect[NumConns];
  logic [NumConns-1:0] pending_expect;

  // ------------------------------------------------------------------
  // MAC monitor

  logic [7:0] frame_bytes[$];
  bit in_frame = 1'b0;
  longint first_cycle;
  longint last_end_cycle = -10;
  logic [DataWidth-1:0] held_data;
  logic [KeepWidth-1:0] held_keep;
  logic held_last;
  logic held_user;
  bit held_beat = 1'b0;
  logic [NumConns-1:0][3:0] ack_req_prev;
  logic [NumConns-1:0][SeqWidth-1:0] rcv_prev;
  logic [NumConns-1:0][3:0] ack_sent_prev;
  logic [NumConns-1:0][3:0] frame_ack_req;
  logic [NumConns-1:0][SeqWidth-1:0] frame_rcv;
  logic [NumConns-1:0][3:0] frame_ack_sent_before;
  logic [NumConns-1:0][3:0] frame_ack_sent_after;
  bit ctl_sent_expected = 1'b0;
  int ctl_sent_conn;
  bit wire_quiet_at_done;
  longint timed_done_cycle = -1;
  bit timed_done = 1'b0;
  int kind_wait[3];
  int ack_wait_count = 0;
  int previous_frame_conn = -1;
  bit previous_frame_moves_max = 1'b0;
  bit kind_waiting_prev[3];
  bit kind_waiting_at_start[3];

  function automatic int conn_of_mac(input logic [47:0] mac);
    for (int c = 0; c < NumConns; c++) if (cfg[c].remote_mac == mac) return c;
    return -1;
  endfunction

  function automatic bit anything_pending();
    if (resend_item != null && resend_item.ready) return 1'b1;
    foreach (data_queue[c, i]) if (data_queue[c][i].ready) return 1'b1;
    return ctl_expect.size() != 0;
  endfunction

  function automatic bit kind_is_waiting(input int kind);
    case (kind)
      KindData: begin
        // the oldest hand-over of a connection, unless a control frame of that connection waits on MAX
        for (int c = 0; c < NumConns; c++) begin
          foreach (data_queue[c][i]) begin
            if (!data_queue[c][i].started) begin
              if (data_queue[c][i].ready && cycle - data_queue[c][i].done_cycle > 2 &&
                  !(ctl_expect.size() != 0 && ctl_expect[0].conn == c &&
                    (ctl_expect[0].kind == CtlAck || ctl_expect[0].kind == CtlRstAck)))
                return 1'b1;
              break;
            end
          end
        end
        return 1'b0;
      end
      KindCtl: return ctl_expect.size() != 0 && ctl_expect[0].kind != CtlAck;
      default: return 1'b0;
    endcase
  endfunction


  // the pure ACK kind waits while a request is open that no starting frame answers
  function automatic void ack_waits(input int kind, input int conn, input bit answers);
    bit request_open;
    request_open = 1'b0;
    for (int c = 0; c < NumConns; c++) begin
      if (frame_ack_req[c] != frame_ack_sent_before[c] && state[c] != StClosed &&
          !(previous_frame_conn == c && previous_frame_moves_max))
        request_open = 1'b1;
    end
    if (!request_open || kind == KindAck) begin
      ack_wait_count = 0;
    end else if (!(answers && frame_ack_req[conn] != frame_ack_sent_before[conn])) begin
      ack_wait_count++;
      if (ack_wait_count > fig_kind_wait) fig_kind_wait = ack_wait_count;
    end
  endfunction

  // a frame counts against the kinds that were waiting when its first beat appeared
  function automatic void frame_started(input int kind);
    for (int k = 0; k < 3; k++) begin
      if (k == kind) kind_wait[k] = 0;
      else if (kind_waiting_at_start[k]) begin
        kind_wait[k]++;
        if (k == KindData) begin
          if (kind_wait[k] > fig_data_wait) fig_data_wait = kind_wait[k];
        end else if (k == KindCtl && kind_wait[k] > fig_ctl_wait) begin
          fig_ctl_wait = kind_wait[k];
        end
      end
    end
  endfunction

  // every frame is parsed here from its bytes alone
  task automatic parse_frame(input bit user, input longint start, input longint stop);
    int n;
    int c;
    int ip;
    int tcp;
    int total;
    int offset;
    int payload_len;
    int hdr;
    int natural;
    int beats;
    logic [5:0] flags;
    int unsigned seq;
    int unsigned ack;
    int unsigned sum;
    logic [7:0] payload[$];
    logic [7:0] segment[$];
    bit with_tag;
    item_t it;
    int kind;

    n = frame_bytes.size();
    c = conn_of_mac({frame_bytes[0], frame_bytes[1], frame_bytes[2], frame_bytes[3],
                     frame_bytes[4], frame_bytes[5]});
    if (c < 0) begin
      fail("frame to an unknown MAC address");
      return;
    end
    check({frame_bytes[6], frame_bytes[7], frame_bytes[8], frame_bytes[9], frame_bytes[10],
           frame_bytes[11]} == cfg[c].local_mac, "source MAC");
    with_tag = {frame_bytes[12], frame_bytes[13]} == 16'h8100;
    check(with_tag == cfg[c].tag_enable, "tag presence");
    if (with_tag) check({frame_bytes[14], frame_bytes[15]} == cfg[c].tag_tci, "tag TCI");
    ip = with_tag ? 18 : 14;
    if (n >= ip) check({frame_bytes[ip-2], frame_bytes[ip-1]} == 16'h0800, "EtherType");

    // only a data frame of a held message ends with the error flag
    if (user) begin
      frames_data++;
      if (data_queue[c].size() == 0) begin
        fail("error frame with nothing handed over");
        return;
      end
      it = data_queue[c].pop_front();
      check(it.started, "error frame not seen starting");
      check(it.aborted || it.undecided, "data frame ended with the error flag but not aborted or held");
      natural = ip + 40 + it.length < 60 ? 60 : ip + 40 + it.length;

      // An error end may come on any beat, but tkeep still drops only bytes past
      // the padded frame, so the frame is cut on a whole beat or at its own end.
      beats = (n + 7) / 8;
      check(n == natural || n == 8 * beats && (8 * beats < natural || 8 * beats - 8 >= natural) ||
              !it.aborted && n == int'(max_frame), $sformatf(
            "error frame of %0d bytes ends inside a beat, padded length %0d", n, natural));
      if (!it.aborted) begin
        check(n == int'(max_frame) || (n == natural && natural >= int'(max_frame)),
              $sformatf("stretch ended at %0d bytes, MAX_FRAME %0d", n, max_frame));
        it.error_ended = 1'b1;
        it.undecided = 1'b0;
      end
      return;
    end
    if (n < ip + 40) begin
      fail($sformatf("good frame of %0d bytes is too short", n));
      return;
    end

    // IPv4
    check(frame_bytes[ip] == 8'h45 && frame_bytes[ip+1] == 8'h00, "IPv4 version, IHL, TOS");
    total = int'({frame_bytes[ip+2], frame_bytes[ip+3]});
    check({frame_bytes[ip+4], frame_bytes[ip+5]} == 16'h0000, "IPv4 identification");
    check({frame_bytes[ip+6], frame_bytes[ip+7]} == 16'h4000, "IPv4 flags");
    check(frame_bytes[ip+8] == 8'd64 && frame_bytes[ip+9] == 8'd6, "IPv4 TTL, protocol");
    check({frame_bytes[ip+12], frame_bytes[ip+13], frame_bytes[ip+14], frame_bytes[ip+15]} ==
          cfg[c].local_ip, "IPv4 source");
    check({frame_bytes[ip+16], frame_bytes[ip+17], frame_bytes[ip+18], frame_bytes[ip+19]} ==
          cfg[c].remote_ip, "IPv4 destination");
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum = csum_add(sum, {frame_bytes[ip+i], frame_bytes[ip+i+1]});
    check(sum == 32'hffff, $sformatf("IPv4 header checksum (sum %h)", sum));

    // TCP
    tcp = ip + 20;
    check({frame_bytes[tcp], frame_bytes[tcp+1]} == cfg[c].local_port, "source port");
    check({frame_bytes[tcp+2], frame_bytes[tcp+3]} == cfg[c].remote_port, "destination port");
    seq = {frame_bytes[tcp+4], frame_bytes[tcp+5], frame_bytes[tcp+6], frame_bytes[tcp+7]};
    ack = {frame_bytes[tcp+8], frame_bytes[tcp+9], frame_bytes[tcp+10], frame_bytes[tcp+11]};
    offset = 4 * int'(frame_bytes[tcp+12][7:4]);
    flags = frame_bytes[tcp+13][5:0];
    check(frame_bytes[tcp+12][3:0] == 4'h0 && frame_bytes[tcp+13][7:6] == 2'b00, "reserved bits");
    check({frame_bytes[tcp+14], frame_bytes[tcp+15]} == cfg[c].rcv_window, "window");
    check({frame_bytes[tcp+18], frame_bytes[tcp+19]} == 16'h0000, "urgent pointer");
    check(offset == (flags[FlagSyn] ? 24 : 20), "data offset");
    if (flags[FlagSyn]) begin
      check({frame_bytes[tcp+20], frame_bytes[tcp+21], frame_bytes[tcp+22], frame_bytes[tcp+23]} ==
            {16'h0204, cfg[c].local_mss}, "MSS option");
    end
    payload_len = total - 20 - offset;
    hdr = tcp + offset;
    if (!user) check(n >= ip + total, "frame shorter than its datagram");
    for (int i = 0; i < payload_len && hdr + i < n; i++) payload.push_back(frame_bytes[hdr+i]);
    for (int i = ip + total; i < n; i++) check(frame_bytes[i] == 8'h00, "padding or stretch byte not zero");
    natural = ip + total < 60 ? 60 : ip + total;

    if (!user) begin
      sum = 0;
      sum = csum_add(sum, cfg[c].local_ip[31:16]);
      sum = csum_add(sum, cfg[c].local_ip[15:0]);
      sum = csum_add(sum, cfg[c].remote_ip[31:16]);
      sum = csum_add(sum, cfg[c].remote_ip[15:0]);
      sum = csum_add(sum, 16'd6);
      sum = csum_add(sum, 16'(total - 20));
      for (int i = tcp; i < ip + total; i++) segment.push_back(frame_bytes[i]);
      sum = csum_bytes(sum, segment);
      check(sum == 32'hffff, $sformatf("TCP checksum (sum %h)", sum));
    end

    if (flags[FlagAck]) begin
      check(ack == frame_rcv[c], $sformatf("ack %h, RCV.NXT %h at the header", ack, frame_rcv[c]));
      check(frame_ack_sent_after[c] == frame_ack_req[c], "ack_sent not copied from ack_req");
    end else begin
      check(ack == 0, "ack number without ACK");
    end

    if (flags == 6'b011000) begin
      // data frame: the oldest outstanding hand-over of its connection
      frames_data++;
      if (data_queue[c].size() == 0) begin
        fail($sformatf("data frame for connection %0d with nothing handed over", c));
        return;
      end
      it = data_queue[c].pop_front();
      check(it.started, "data frame not seen starting");
      check(seq == it.seq, $sformatf("conn %0d data seq %h, expected %h", c, seq, it.seq));
      check(payload_len == it.length, $sformatf("payload length %0d, expected %0d", payload_len,
                                                it.length));
      begin
        for (int i = 0; i < payload.size() && i < it.bytes.size(); i++) begin
          if (payload[i] != it.bytes[i]) begin
            fail($sformatf("payload byte %0d is %h, expected %h", i, payload[i], it.bytes[i]));
            break;
          end
        end
      end
      begin
        check(!it.aborted, "aborted message sent as a good frame");
        check(!it.undecided, "undecided message ended as a good frame");
        check(n >= natural, "good frame shorter than its datagram");
        if (n > natural) begin
          check(it.held, "frame stretched without a held message");
          frames_stretched++;
        end else begin
          check(n == natural, "frame length");
        end
        if (int'(it.seq + it.length - m_max[c]) > 0) m_max[c] = it.seq + it.length;
        if (it.kind == SlotRetrans) frames_retrans++;
      end
      return;
    end

    check(payload_len == 0 && n == natural, "control frame length");
    if (ctl_expect.size() != 0 && ctl_expect[0].conn == c &&
        ((flags == 6'b000010 && ctl_expect[0].kind == CtlSyn) ||
         (flags == 6'b010001 && ctl_expect[0].kind == CtlFin) ||
         (flags == 6'b000100 && ctl_expect[0].kind == CtlRst) ||
         (flags == 6'b010100 && ctl_expect[0].kind == CtlRstAck) ||
         (flags == 6'b010000 && ctl_expect[0].kind == CtlAck &&
          frame_ack_req[c] == frame_ack_sent_before[c]))) begin
      ctl_req_t r;
      r = ctl_expect.pop_front();
      frames_ctl++;
      if (r.kind == CtlRstAck || r.kind == CtlAck) begin
        check(seq == m_max[c] + 32'(m_fin[c]), $sformatf("%s seq %h, expected MAX %h", r.kind.name(),
                                                          seq, m_max[c] + 32'(m_fin[c])));
      end else begin
        check(seq == r.seq, $sformatf("%s seq %h, expected %h", r.kind.name(), seq, r.seq));
      end
      if (r.kind == CtlFin) m_fin[c] = 1'b1;
      ctl_sent_expected = 1'b1;
      ctl_sent_conn = c;
    end else if (flags == 6'b010000 && ctl_expect.size() != 0 && ctl_expect[0].conn == c &&
                 ctl_expect[0].kind == CtlAck) begin
      // a requested ACK and a pending one look alike: the sent pulse tells them apart
      check(seq == m_max[c] + 32'(m_fin[c]), "ACK seq");
      ack_ambiguous = 1'b1;
      ack_ambiguous_conn = c;
    end else if (flags == 6'b010000) begin
      frames_ack++;
      check(frame_ack_req[c] != frame_ack_sent_before[c], $sformatf(
            "pure ACK for connection %0d without a request", c));
      check(seq == m_max[c] + 32'(m_fin[c]), "pure ACK seq");
    end else begin
      fail($sformatf("unexpected frame, flags %b, connection %0d", flags, c));
    end
  endtask

  task automatic monitor();
    bit moved;
    moved = mac_tx_tvalid && mac_tx_tready;

    if (mac_tx_tvalid) begin
      if (held_beat) begin
        check(mac_tx_tdata == held_data && mac_tx_tkeep == held_keep && mac_tx_tlast == held_last &&
              mac_tx_tuser == held_user, "beat changed before it moved");
      end
      check(mac_tx_tlast || mac_tx_tkeep == 8'hff, "partial beat before the last");
      check(!mac_tx_tuser || mac_tx_tlast, "tuser without tlast");
      check(mac_tx_tkeep[0] && (mac_tx_tkeep & (mac_tx_tkeep + 1'b1)) == 0, "tkeep not contiguous");
      if (!in_frame) begin
        int c;
        in_frame = 1'b1;
        first_cycle = cycle;
        kind_waiting_at_start = kind_waiting_prev;
        frame_ack_req = ack_req_prev;
        frame_rcv = rcv_prev;
        frame_ack_sent_before = ack_sent_prev;
        frame_ack_sent_after = view.ack_sent;
        frame_classified = 1'b0;
        frame_item = null;
        if (last_end_cycle >= 0) begin
          int gap;
          gap = int'(cycle - last_end_cycle - 1);
          if (gap <= 8 && gap > fig_gap) fig_gap = gap;
          fig_gap_samples++;
        end
        // the oldest ready hand-over of the connection, if this turns out to be data
        c = conn_of_mac(lanes_mac(mac_tx_tdata));
        frame_conn = c;
        if (c >= 0) begin
          foreach (data_queue[c][i]) begin
            if (!data_queue[c][i].started) begin
              if (data_queue[c][i].ready) frame_item = data_queue[c][i];
              break;
            end
          end
        end
      end
    end else if (in_frame) begin
      fail("tvalid dropped inside a frame");
    end

    // the stretch limit moves SCH back in the cycle its last beat is presented
    if (mac_tx_tvalid && mac_tx_tlast && mac_tx_tuser && !held_beat && frame_conn >= 0 &&
        frame_item != null && !frame_item.aborted && !frame_item.abort_deferred) begin
      m_sch[frame_conn] = frame_item.seq;
      sch_expect[frame_conn] = frame_item.seq;
    end
    held_beat = mac_tx_tvalid && !mac_tx_tready;
    held_data = mac_tx_tdata;
    held_keep = mac_tx_tkeep;
    held_last = mac_tx_tlast;
    held_user = mac_tx_tuser;

    if (stretch_timed && !mac_tx_tready) stretch_timed = 1'b0;
    if (moved) begin
      for (int i = 0; i < 8; i++) begin
        if (mac_tx_tkeep[i]) frame_bytes.push_back(mac_tx_tdata[8*i+:8]);
      end
      if (!frame_classified && frame_conn >= 0 &&
          frame_bytes.size() >= (cfg[frame_conn].tag_enable ? 52 : 48)) begin
        classify_frame(1'b0);
      end
      if (mac_tx_tlast) begin
        if (!frame_classified) classify_frame(mac_tx_tuser);
        if (mac_tx_tuser) frames_error++;
        else frames_good++;
        if (stretch_timed && mac_tx_tready) begin
          int lat;
          lat = int'(cycle - stretch_decide_cycle);
          if (lat > fig_decide_to_last) fig_decide_to_last = lat;
          fig_decide_samples++;
        end
        stretch_timed = 1'b0;
        parse_frame(mac_tx_tuser, first_cycle, cycle);
        frame_bytes.delete();
        in_frame = 1'b0;
        last_end_cycle = cycle;
      end
    end
  endtask


  // a frame is known to be data once its flags have moved
  function automatic void classify_frame(input bit error_end);
    int kind;
    logic [7:0] flags;
    frame_classified = 1'b1;
    kind = KindAck;
    if (frame_bytes.size() >= (cfg[frame_conn].tag_enable ? 52 : 48)) begin
      flags = frame_bytes[cfg[frame_conn].tag_enable ? 51 : 47];
    end else begin
      flags = '0;
    end
    if ((flags == 8'h18 || error_end) && frame_item != null) begin
      item_t it;
      it = frame_item;
      it.started = 1'b1;
      kind = KindData;
      if (it.abort_deferred) begin
        it.aborted = 1'b1;
        held_aborted_wire++;
      end
      if (timed_done && it == timed_item) begin
        int lat;
        lat = int'(first_cycle - timed_done_cycle);
        if (lat > fig_done_to_first) fig_done_to_first = lat;
        fig_done_samples++;
        timed_done = 1'b0;
      end
      if (it.kind != SlotMessage) begin
        int lat;
        lat = int'(first_cycle - it.done_cycle);
        if (lat > fig_resend_done_to_first) fig_resend_done_to_first = lat;
      end
    end else begin
      if (frame_item != null && frame_item.abort_deferred) begin
        remove_item(frame_item);
        held_aborted_unsent++;
      end
      // a requested ACK is counted with the pure ACKs, as the two look alike
      if (flags != 8'h10 && flags != 8'h18) kind = KindCtl;
    end
    frame_started(kind);
    ack_waits(kind, frame_conn, flags[4]);
    previous_frame_conn = frame_conn;
    previous_frame_moves_max = flags == 8'h18 || flags == 8'h11;
  endfunction

  function automatic logic [47:0] lanes_mac(input logic [63:0] d);
    return {d[7:0], d[15:8], d[23:16], d[31:24], d[39:32], d[47:40]};
  endfunction


  // ------------------------------------------------------------------
  // message writer



  function automatic int pick_conn(input int mask);
    int tries;
    int c;
    for (tries = 0; tries < 64; tries++) begin
      c = $urandom_range(NumConns - 1);
      if (mask[c] && state[c] != StClosed) return c;
    end
    return -1;
  endfunction

  function automatic void msg_start();
    int c;
    int len;
    item_t it;
    c = msg_force_conn >= 0 ? msg_force_conn : pick_conn(msg_conn_mask);
    if (c < 0) return;
    len = msg_force_length > 0 ? msg_force_length : $urandom_range(msg_max, msg_min);
    it = new();
    it.id = next_id++;
    it.conn = c;
    it.seq = m_nxt[c];
    it.length = len;
    it.kind = SlotMessage;
    for (int i = 0; i < len; i++) it.bytes.push_back(8'($urandom));
    it.held = msg_force_held >= 0 ? msg_force_held[0] : $urandom_range(99) < held_percent;
    msg_drop_it = !it.held && $urandom_range(99) < drop_percent;
    msg_commit_it = msg_force_commit >= 0 ? msg_force_commit[0] : $urandom_range(2) != 0;
    msg_decide_wait = msg_force_decide >= 0 ? msg_force_decide : $urandom_range(decide_max, 1);
    msg_item = it;
    msg_phase = MsgClaim;
  endfunction

  // ------------------------------------------------------------------
  // send buffer writer



  function automatic void resend_start();
    int c;
    item_t it;
    int unsigned deferred;
    int kind_pick;
    c = resend_force_conn >= 0 ? resend_force_conn : pick_conn(255);
    if (c < 0) return;
    it = new();
    it.id = next_id++;
    it.conn = c;
    deferred = m_nxt[c] - m_sch[c];
    kind_pick = resend_force_conn >= 0 ? 0 : $urandom_range(2);
    // a forced request stands for one computed before a message of its connection was claimed
    if (deferred != 0 && int'(deferred) > 0 && (!view.msg_pending[c] || resend_force_conn >= 0) &&
        kind_pick != 1 && held_item == null) begin
      it.kind = kind_pick == 2 ? SlotProbe : SlotNew;
      it.seq = m_sch[c];
      it.length = it.kind == SlotProbe ? 1 : (deferred > 512 ? 512 : int'(deferred));
      if (resend_force_conn < 0) it.length = $urandom_range(it.length, 1);
    end else if (m_max[c] != una[c]) begin
      int unsigned sent;
      sent = m_max[c] - una[c];
      it.kind = SlotRetrans;
      it.seq = una[c];
      it.length = sent > 512 ? 512 : int'(sent);
    end else begin
      return;
    end
    for (int i = 0; i < it.length; i++) begin
      if (!stream.exists(key(c, it.seq + i))) begin
        fail($sformatf("resend %s conn %0d seq %h len %0d of a byte never committed (una %h max %h sch %h nxt %h)",
                       it.kind.name(), c, it.seq, it.length, una[c], m_max[c], m_sch[c], m_nxt[c]));
        return;
      end
      it.bytes.push_back(stream[key(c, it.seq+i)]);
    end
    resend_drop_it = it.kind != SlotRetrans && $urandom_range(99) < resend_drop_percent;
    resend_item = it;
    resend_ask_cycle = cycle;
    resend_phase = ResendClaim;
  endfunction

  // ------------------------------------------------------------------
  // one cycle: sample what the DUT did, update the reference, drive the next


  task automatic apply_claims();
    for (int c = 0; c < NumConns; c++) sch_before_claims[c] = m_sch[c];
    if (slot_msg.claim) begin
      msg_slot = int'(slot_msg.offer_slot);
      msg_item.slot = msg_slot;
      msg_phase = MsgWrite;
      msg_beat = 0;
    end
    if (slot_resend.claim) begin
      int lat;
      resend_slot = int'(slot_resend.offer_slot);
      resend_item.slot = resend_slot;
      check(slot_resend.offer_slot != slot_msg.offer_slot || !slot_msg.offer,
            "one slot offered to both writers");
      data_queue[resend_item.conn].push_back(resend_item);
      if (resend_item.kind != SlotRetrans) begin
        check(view.sch[resend_item.conn] == resend_item.seq, "resend claim seq is not SCH");
        m_sch[resend_item.conn] = resend_item.seq + resend_item.length;
      end
      lat = int'(cycle - resend_ask_cycle);
      if (lat > fig_resend_wait) fig_resend_wait = lat;
      resend_phase = ResendWrite;
      resend_beat = 0;
    end
  endtask

  function automatic void remove_item(input item_t it);
    foreach (data_queue[it.conn][i]) begin
      if (data_queue[it.conn][i] == it) begin
        data_queue[it.conn].delete(i);
        return;
      end
    end
  endfunction

  function automatic void commit_bytes(input item_t it);
    for (int i = 0; i < it.length; i++) stream[key(it.conn, it.seq+i)] = it.bytes[i];
    m_nxt[it.conn] = it.seq + it.length;
  endfunction

  // the grant, from the bench's own pointers as they stood before this cycle's claims
  function automatic bit model_grant(input item_t it);
    int unsigned room;
    room = una_prev[it.conn] + 32'(wnd_prev[it.conn]) - it.seq;
    return takes[it.conn] && sch_before_claims[it.conn] == it.seq && !room[31] &&
        room >= 32'(it.length) &&
        !stale_conn[it.conn];
  endfunction


  task automatic apply_writer_events();
    // message done, drop and decide as driven in this cycle; a message is
    // handed over at its grant, after any resend claimed while it was written
    if (slot_msg.done) begin
      item_t it;
      it = msg_item;
      if (model_grant(it)) begin
        data_queue[it.conn].push_back(it);
        it.ready = 1'b1;
        it.done_cycle = cycle;
        it.undecided = it.held;
        m_sch[it.conn] = it.seq + it.length;
        if (it.held) held_item = it;
        else commit_bytes(it);
        if (!anything_pending_except(it) && !in_frame && !mac_tx_tvalid && msg_timed) begin
          timed_done = 1'b1;
          timed_done_cycle = cycle;
          timed_item = it;
        end
      end else begin
        if (!it.held) commit_bytes(it);
        else held_item = it;
        it.resolved = 1'b1;
      end
      if (!it.held) msg_item = null;
    end
    if (slot_msg.drop) begin
      remove_item(msg_item);
      msg_item = null;
    end
    if (slot_msg.decide) begin
      item_t it;
      it = held_item;
      if (slot_msg.decide_commit) begin
        commit_bytes(it);
        if (!it.resolved && !it.error_ended) begin
          if (it.undecided && it.started && frame_item == it && in_frame && stretching(it) && mac_tx_tready) begin
            stretch_timed = 1'b1;
            stretch_decide_cycle = cycle;
          end
          it.undecided = 1'b0;
        end
      end else if (!it.resolved && !it.error_ended) begin
        it.undecided = 1'b0;
        m_sch[it.conn] = it.seq;
        if (it.started) begin
          it.aborted = 1'b1;
          held_aborted_wire++;
        end else if (in_frame && !frame_classified && frame_item == it) begin
          it.abort_deferred = 1'b1;
        end else begin
          remove_item(it);
          held_aborted_unsent++;
        end
      end
      held_item = null;
      msg_item = null;
    end
    if (slot_resend.done) begin
      resend_item.ready = 1'b1;
      resend_item.done_cycle = cycle;
      resend_item = null;
    end
    if (slot_resend.drop) begin
      remove_item(resend_item);
      if (resend_item.kind != SlotRetrans) m_sch[resend_item.conn] = resend_item.seq;
      resend_item = null;
    end
  endtask

  function automatic bit anything_pending_except(input item_t it);
    foreach (data_queue[c, i]) begin
      if (data_queue[c][i] != it && data_queue[c][i].ready) return 1'b1;
    end
    return ctl_expect.size() != 0;
  endfunction

  // the frame of a held message is past its payload
  function automatic bit stretching(input item_t it);
    int hdr;
    hdr = (cfg[it.conn].tag_enable ? 58 : 54);
    return frame_bytes.size() >= hdr + it.length;
  endfunction

  // drive the writers for the next cycle
  task automatic drive_writers();
    slot_msg.wr_valid <= 1'b0;
    slot_msg.done <= 1'b0;
    slot_msg.drop <= 1'b0;
    slot_msg.decide <= 1'b0;
    slot_resend.wr_valid <= 1'b0;
    slot_resend.done <= 1'b0;
    slot_resend.drop <= 1'b0;
    msg_want <= 1'b0;
    resend_want <= 1'b0;

    case (msg_phase)
      MsgIdle: begin
        if (msg_enable && msgs_left > 0 && held_item == null) msg_start();
        if (msg_phase == MsgClaim) begin
          msgs_left--;
          msg_want <= 1'b1;
          msg_claim_conn <= ConnWidth'(msg_item.conn);
          msg_claim_seq <= msg_item.seq;
        end
      end
      MsgClaim: msg_want <= 1'b1;
      MsgWrite: begin
        if ($urandom_range(99) >= msg_gap_percent) begin
          logic [63:0] word;
          word = '0;
          for (int i = 0; i < 8; i++) begin
            if (8 * msg_beat + i < msg_item.length) word[8*i+:8] = msg_item.bytes[8*msg_beat+i];
            else word[8*i+:8] = 8'($urandom);
          end
          slot_msg.wr_valid <= 1'b1;
          slot_msg.wr_slot <= SlotIdWidth'(msg_slot);
          slot_msg.wr_index <= SlotIndexWidth'(msg_beat);
          slot_msg.wr_data <= word;
          msg_beat++;
          if (8 * msg_beat >= msg_item.length) msg_phase = MsgDone;
        end
      end
      MsgDone: begin
        if (msg_drop_it) begin
          slot_msg.drop <= 1'b1;
          slot_msg.drop_slot <= SlotIdWidth'(msg_slot);
          msg_phase = MsgIdle;
        end else begin
          slot_msg.done <= 1'b1;
          slot_msg.done_slot <= SlotIdWidth'(msg_slot);
          slot_msg.done_length <= MsgLenWidth'(msg_item.length);
          slot_msg.done_sum <= 16'(csum_bytes(0, msg_item.bytes));
          slot_msg.done_held <= msg_item.held;
          msg_phase = msg_item.held ? MsgUndecided : MsgIdle;
        end
      end
      MsgUndecided: begin
        if (msg_decide_wait > 0) begin
          msg_decide_wait--;
        end else begin
          slot_msg.decide <= 1'b1;
          slot_msg.decide_slot <= SlotIdWidth'(msg_slot);
          slot_msg.decide_commit <= msg_commit_it;
          msg_phase = MsgIdle;
        end
      end
      default: ;
    endcase

    case (resend_phase)
      ResendIdle: begin
        if (resend_force_conn >= 0 || (resend_enable && $urandom_range(99) < 10)) resend_start();
        resend_force_conn = -1;
        if (resend_phase == ResendClaim) begin
          resend_want <= 1'b1;
          resend_kind <= resend_item.kind;
          resend_claim_conn <= ConnWidth'(resend_item.conn);
          resend_claim_seq <= resend_item.seq;
          resend_claim_length <= MsgLenWidth'(resend_item.length);
        end
      end
      ResendClaim: resend_want <= 1'b1;
      ResendWrite: begin
        logic [63:0] word;
        word = '0;
        for (int i = 0; i < 8; i++) begin
          if (8 * resend_beat + i < resend_item.length) word[8*i+:8] = resend_item.bytes[8*resend_beat+i];
        end
        slot_resend.wr_valid <= 1'b1;
        slot_resend.wr_slot <= SlotIdWidth'(resend_slot);
        slot_resend.wr_index <= SlotIndexWidth'(resend_beat);
        slot_resend.wr_data <= word;
        resend_beat++;
        if (8 * resend_beat >= resend_item.length) resend_phase = ResendDone;
      end
      ResendDone: begin
        if (resend_drop_it) begin
          slot_resend.drop <= 1'b1;
          slot_resend.drop_slot <= SlotIdWidth'(resend_slot);
        end else begin
          slot_resend.done <= 1'b1;
          slot_resend.done_slot <= SlotIdWidth'(resend_slot);
          slot_resend.done_length <= MsgLenWidth'(resend_item.length);
          slot_resend.done_sum <= 16'(csum_bytes(0, resend_item.bytes));
        end
        resend_phase = ResendIdle;
      end
      default: ;
    endcase
  endtask

  // ------------------------------------------------------------------


  task automatic open_conn_now(input int c);
    open_request = c;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > Timeout) begin
      fail("timeout");
      $finish;
    end

    // what moved in this cycle
    if (rst_n) begin
      monitor();
      if (ctl.valid && ctl.ready) begin
        ctl_expect.push_back(ctl_drive.pop_front());
      end
      apply_claims();
      apply_writer_events();
      if (ack_ambiguous_q) begin
        if (ctl.sent) begin
          void'(ctl_expect.pop_front());
          frames_ctl++;
          ctl_sent_expected_q = 1'b1;
          ctl_sent_conn_q = ack_ambiguous_conn;
        end else begin
          frames_ack++;
        end
      end
      if (ctl_sent_expected_q) begin
        check(ctl.sent && ctl.sent_conn == ConnWidth'(ctl_sent_conn_q), "control frame sent pulse");
      end else begin
        check(!ctl.sent, "sent pulse without a control frame");
      end
      ctl_sent_expected_q = ctl_sent_expected;
      ack_ambiguous_q = ack_ambiguous;
      ack_ambiguous = 1'b0;
      ctl_sent_conn_q = ctl_sent_conn;
      ctl_sent_expected = 1'b0;
      count_frames += int'(count.tx_frames);
      count_error += int'(count.tx_error_frames);
      count_retrans += int'(count.tx_retrans);
      count_ctl += int'(count.tx_ctl_frames);
      check(count.msg_commit == 0 && count.rx_frames == 0 && count.buf_corr == 0,
            "count field outside the transmit unit's own");
    end else begin
      check(!mac_tx_tvalid || cycle < 2, "tvalid in reset");
    end

    for (int k = 0; k < 3; k++) kind_waiting_prev[k] = kind_is_waiting(k);
    ack_req_prev = ack_req;
    rcv_prev = rcv_nxt;
    ack_sent_prev = view.ack_sent;
    una_prev = una;
    wnd_prev = snd_wnd;

    // pointer checks, one cycle after the reference moved
    if (rst_n && check_pointers) begin
      for (int c = 0; c < NumConns; c++) begin
        if (state[c] != StClosed) begin
          check(view.sch[c] == sch_expect[c], $sformatf("conn %0d SCH %h, expected %h", c,
                                                        view.sch[c], sch_expect[c]));
          check(view.max[c] == max_expect[c], $sformatf("conn %0d MAX %h, expected %h", c,
                                                        view.max[c], max_expect[c]));
        end
      end
      check(view.msg_pending == pending_expect, $sformatf("msg_pending %b, expected %b",
                                                          view.msg_pending, pending_expect));
    end
    for (int c = 0; c < NumConns; c++) begin
      sch_expect[c] = m_sch[c];
      max_expect[c] = m_max[c];
    end
    pending_expect = '0;
    if (msg_item != null && (msg_phase == MsgWrite || msg_phase == MsgDone) && !slot_msg.done)
      pending_expect[msg_item.conn] = 1'b1;
    check_pointers = rst_n;

    // next cycle's inputs
    open_valid <= 1'b0;
    mac_tx_tready <= $urandom_range(99) < ready_percent;
    if (ctl.valid && ctl.ready) ctl.valid <= 1'b0;
    if (!(ctl.valid && !ctl.ready) && ctl_drive.size() > (ctl.valid && ctl.ready ? 0 : 0)) begin
      if (ctl_drive.size() != 0 && !(ctl.valid && !ctl.ready)) begin
        ctl.valid <= 1'b1;
        ctl.kind <= ctl_drive[0].kind;
        ctl.conn_id <= ConnWidth'(ctl_drive[0].conn);
        ctl.seq <= ctl_drive[0].seq;
      end
    end
    if (ctl_enable && ctl_drive.size() < 2 && $urandom_range(99) < 3) begin
      ctl_req_t r;
      r.conn = $urandom_range(NumConns - 1);
      r.kind = btw_tcp_ctl_e'($urandom_range(4));
      r.seq = $urandom;
      if (r.kind == CtlSyn) r.seq = m_iss[r.conn];
      if (r.kind == CtlFin) r.seq = m_max[r.conn];
      ctl_drive.push_back(r);
    end
    if (ack_enable && $urandom_range(99) < 4) begin
      int c;
      c = $urandom_range(NumConns - 1);
      if (state[c] != StClosed) begin
        ack_req[c] <= ack_req[c] + 1'b1;
        rcv_nxt[c] <= rcv_nxt[c] + $urandom_range(1400);
      end
    end
    if (rst_n) drive_writers();
    if (open_request >= 0) begin
      int c;
      c = open_request;
      open_valid <= 1'b1;
      open_conn <= ConnWidth'(c);
      state[c] <= StEstablished;
      takes[c] <= 1'b1;
      snd_wnd[c] <= 16'hffff;
      m_iss[c] = cfg[c].iss;
      m_sch[c] = cfg[c].iss + 1;
      m_max[c] = cfg[c].iss + 1;
      m_nxt[c] = cfg[c].iss + 1;
      m_fin[c] = 1'b0;
      una[c] <= cfg[c].iss + 1;
      open_request = -1;
    end
  endtask


  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // wait until nothing is left in flight
  task automatic drain(input int limit);
    int n;
    n = 0;
    while (n < limit && ((msg_enable && msgs_left > 0) || msg_phase != MsgIdle || resend_phase != ResendIdle || held_item != null ||
                         in_frame || mac_tx_tvalid || ctl_drive.size() != 0 ||
                         ctl_expect.size() != 0 || queued_data() != 0 || ack_outstanding())) begin
      step();
      n++;
    end
    if (n >= limit) begin
      fail("traffic did not drain");
      $display("  msg phase %s left %0d, resend phase %s, held %0d, in frame %0d, tvalid %0d, ctl %0d/%0d, data %0d, ack %0d",
               msg_phase.name(), msgs_left, resend_phase.name(), held_item != null, in_frame,
               mac_tx_tvalid, ctl_drive.size(), ctl_expect.size(), queued_data(), ack_outstanding());
      foreach (data_queue[c, i])
        $display("  conn %0d item %0d seq %h len %0d ready %0d started %0d undecided %0d aborted %0d",
                 c, data_queue[c][i].id, data_queue[c][i].seq, data_queue[c][i].length,
                 data_queue[c][i].ready, data_queue[c][i].started, data_queue[c][i].undecided,
                 data_queue[c][i].aborted);
    end
    steps(4);
  endtask

  function automatic int queued_data();
    int n;
    n = 0;
    for (int c = 0; c < NumConns; c++) n += data_queue[c].size();
    return n;
  endfunction

  function automatic bit ack_outstanding();
    for (int c = 0; c < NumConns; c++) begin
      if (ack_req[c] != view.ack_sent[c] && state[c] != StClosed) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic random_cfg();
    for (int c = 0; c < NumConns; c++) begin
      cfg[c].local_mac <= {16'h0200, 32'($urandom)};
      cfg[c].remote_mac <= {8'h0a, 8'(c), 32'($urandom)};
      cfg[c].tag_enable <= 1'($urandom_range(1));
      cfg[c].tag_tci <= 16'($urandom);
      cfg[c].local_ip <= $urandom;
      cfg[c].remote_ip <= $urandom;
      cfg[c].local_port <= 16'($urandom);
      cfg[c].remote_port <= 16'($urandom);
      cfg[c].iss <= $urandom;
      cfg[c].rcv_window <= 16'($urandom);
      cfg[c].local_mss <= 16'($urandom);
      cfg[c].rto_init <= '0;
      cfg[c].rto_max <= '0;
      cfg[c].retry_limit <= '0;
      cfg[c].time_wait <= '0;
    end
  endtask

  task automatic open_all();
    for (int c = 0; c < NumConns; c++) begin
      open_conn_now(c);
      step();
      step();
    end
    steps(2);
  endtask

  // ------------------------------------------------------------------

  initial begin
    int seed_unused;
    mac_tx_tready = 1'b1;
    open_valid = 1'b0;
    open_conn = '0;
    max_frame = 14'd1514;
    state = {NumConns{StClosed}};
    takes = '0;
    una = '0;
    snd_wnd = '0;
    rcv_nxt = '0;
    ack_req = '0;
    cfg = '0;
    msg_want = 1'b0;
    resend_want = 1'b0;
    resend_kind = SlotNew;
    msg_claim_conn = '0;
    msg_claim_seq = '0;
    resend_claim_conn = '0;
    resend_claim_seq = '0;
    resend_claim_length = '0;
    slot_msg.wr_valid = 1'b0;
    slot_msg.wr_slot = '0;
    slot_msg.wr_index = '0;
    slot_msg.wr_data = '0;
    slot_msg.done = 1'b0;
    slot_msg.done_slot = '0;
    slot_msg.done_length = '0;
    slot_msg.done_sum = '0;
    slot_msg.done_held = 1'b0;
    slot_msg.decide = 1'b0;
    slot_msg.decide_slot = '0;
    slot_msg.decide_commit = 1'b0;
    slot_msg.drop = 1'b0;
    slot_msg.drop_slot = '0;
    slot_resend.wr_valid = 1'b0;
    slot_resend.wr_slot = '0;
    slot_resend.wr_index = '0;
    slot_resend.wr_data = '0;
    slot_resend.done = 1'b0;
    slot_resend.done_slot = '0;
    slot_resend.done_length = '0;
    slot_resend.done_sum = '0;
    slot_resend.drop = 1'b0;
    slot_resend.drop_slot = '0;
    ctl.valid = 1'b0;
    ctl.kind = CtlAck;
    ctl.conn_id = '0;
    ctl.seq = '0;
    for (int c = 0; c < NumConns; c++) stale_conn[c] = 1'b0;

    // reset, with the MAC ready throughout
    random_cfg();
    steps(6);
    rst_n <= 1'b1;
    step();
    check(!mac_tx_tvalid, "tvalid in the first cycle after reset");
    check(!slot_msg.offer && !slot_resend.offer && !ctl.ready, "transfer offered after reset");
    step();
    open_all();

    // single messages on an idle wire: done to the first beat
    msg_enable = 1'b1;
    msg_timed = 1'b1;
    for (int i = 0; i < 24; i++) begin
      msg_force_conn = i % NumConns;
      msg_force_length = 1 + $urandom_range(511);
      msg_force_held = int'(i % 3 == 0);
      msg_force_commit = 1;
      msg_force_decide = 2;
      msgs_left = 1;
      drain(3000);
    end
    msg_timed = 1'b0;

    // back-to-back committed 64-byte messages on one connection
    fig_gap = 0;
    fig_gap_samples = 0;
    last_end_cycle = -10;
    msg_force_conn = 3;
    msg_force_length = 64;
    msg_force_held = 0;
    msgs_left = 60;
    drain(5000);
    $display("back-to-back: %0d frames, largest gap %0d idle cycles", fig_gap_samples, fig_gap);
    check(fig_gap <= 1, $sformatf("back-to-back gap of %0d idle cycles", fig_gap));
    back_to_back_gap = fig_gap;
    check(frames_data >= 84, "back-to-back frames missing");

    // A message is claimed while older deferred data waits, and the resend of
    // that data is claimed after it. SCH then meets the message at its done,
    // so it is granted, and its frame must follow the resend's.
    begin
      int c;
      int frames_before;
      c = 2;
      takes[c] <= 1'b0;
      step();
      msg_force_conn = c;
      msg_force_length = 94;
      msgs_left = 1;
      drain(3000);
      takes[c] <= 1'b1;
      step();
      msg_force_length = 196;
      msgs_left = 1;
      while (msg_phase != MsgWrite) step();
      resend_force_conn = c;
      frames_before = frames_data;
      drain(3000);
      check(frames_data == frames_before + 2, "deferred data and the message behind it not both sent");
      check(m_sch[c] == m_nxt[c], "SCH short of NXT after the deferred data and the message");
    end

    // stretched frames: decisions at every delay, some past MAX_FRAME
    max_frame <= 14'd300;
    for (int d = 0; d < 48; d++) begin
      msg_force_conn = d % NumConns;
      msg_force_length = 1 + $urandom_range(120);
      msg_force_held = 1;
      msg_force_decide = d;
      msg_force_commit = int'(d % 4 != 3);
      msgs_left = 1;
      drain(3000);
    end

    // random traffic: every writer, control requests, ACK requests, a stalling MAC
    max_frame <= 14'd1514;
    msg_force_conn = -1;
    msg_force_length = 0;
    msg_force_held = -1;
    msg_force_decide = -1;
    msg_force_commit = -1;
    held_percent = 30;
    drop_percent = 10;
    decide_max = 300;
    msg_gap_percent = 20;
    resend_enable = 1'b1;
    resend_drop_percent = 5;
    ctl_enable = 1'b1;
    ack_enable = 1'b1;
    ready_percent = 70;
    msgs_left = 600;
    while (msgs_left > 0) begin
      step();
      if ($urandom_range(999) == 0) begin
        int c;
        c = $urandom_range(NumConns - 1);
        if (msg_item == null || msg_item.conn != c) begin
          una[c] <= m_max[c];
          snd_wnd[c] <= $urandom_range(3) == 0 ? 16'd300 : 16'hffff;
        end
      end
    end
    ctl_enable = 1'b0;
    resend_enable = 1'b0;
    ack_enable = 1'b0;
    drain(20000);

    // a connection that closes with data waiting is not sent to
    ready_percent = 0;
    msg_force_conn = 5;
    msg_force_length = 200;
    msg_force_held = 0;
    held_percent = 0;
    drop_percent = 0;
    msg_gap_percent = 0;
    msgs_left = 3;
    steps(200);
    state[5] <= StClosed;
    takes[5] <= 1'b0;
    for (int i = 0; i < 2; i++) begin
      item_t it;
      if (data_queue[5].size() > 1) begin
        it = data_queue[5][data_queue[5].size()-1];
        if (!it.started) data_queue[5].pop_back();
      end
    end
    ready_percent = 100;
    steps(400);
    data_queue[5].delete();
    state[5] <= StEstablished;
    steps(20);

    $display("figures: done to first beat %0d cycles (%0d samples), decision to last beat %0d (%0d), back-to-back gap %0d",
             fig_done_to_first, fig_done_samples, fig_decide_to_last, fig_decide_samples,
             back_to_back_gap);
    $display("figures: resend request to claim %0d cycles, resend done to first beat %0d",
             fig_resend_wait, fig_resend_done_to_first);
    $display("figures: longest wait behind frames of other kinds: pure ACK %0d, control %0d, data %0d",
             fig_kind_wait, fig_ctl_wait, fig_data_wait);
    $display("frames: %0d good, %0d error, %0d stretched, %0d data, %0d control, %0d pure ACK, %0d retransmissions",
             frames_good, frames_error, frames_stretched, frames_data, frames_ctl, frames_ack,
             frames_retrans);
    $display("held aborts: %0d before the frame, %0d on the wire", held_aborted_unsent,
             held_aborted_wire);
    check(fig_done_to_first <= 3 && fig_done_samples > 10, "done to first beat over 3 cycles");
    check(fig_decide_to_last <= 1 && fig_decide_samples > 5, "decision to last beat over 1 cycle");
    check(fig_kind_wait <= 2, "pure ACKs waited behind more than two frames of other kinds");
    check(fig_ctl_wait <= 2, "control frames waited behind more than two frames of other kinds");
    check(fig_data_wait <= 2, "data frames waited behind more than two frames of other kinds");
    check(count_frames == frames_good && count_error == frames_error, "frame counters");
    check(count_retrans == frames_retrans, "retransmission counter");
    check(count_ctl == frames_ctl + frames_ack, "control frame counter");
    check(frames_error > 0 && frames_stretched > 0 && frames_retrans > 0 && frames_ack > 0,
          "a frame kind was never exercised");
    $display("%0d checks: %0d passed, %0d failed", checks, checks - errors, errors);
    if (errors != 0) $fatal(1, "btw_tcp_tx_tb: %0d errors", errors);
    $finish;
  end

endmodule
