module btw_tcp_msg_in_tb;
  import btw_tcp_pkg::*;

  localparam int Conns = NumConns;
  localparam int RingBytes = BufConnBytes;
  localparam int RoomLimit = BufConnBytes - BufSpaceNeeded;
  localparam int StatusDeadline = 3;
  localparam int WriteBound = 8;
  localparam int WaitBound = 10;

  localparam int Idle = 0;
  localparam int Body = 1;
  localparam int Held = 2;
  localparam int Discard = 3;

  localparam int CsClosed = 0;
  localparam int CsOpened = 1;
  localparam int CsEstab = 2;
  localparam int CsStopped = 3;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic last;
    logic [1:0] user;
    logic [ConnWidth-1:0] dest;
    int gap;
  } beat_t;

  typedef struct {
    int conn;
    int epoch;
    int outcome;
    bit race;
    bit seq_known;
    logic [SeqWidth-1:0] seq;
    int length;
    bit length_known;
    int end_cycle;
    byte unsigned bytes[$];
  } expect_t;

  typedef struct {
    int conn;
    int epoch;
    logic [SeqWidth-1:0] seq;
    int length;
    int end_cycle;
  } landing_t;

  logic clk;
  logic rst_n;

  logic [DataWidth-1:0] s_msg_tdata;
  logic [KeepWidth-1:0] s_msg_tkeep;
  logic s_msg_tvalid;
  logic s_msg_tready;
  logic s_msg_tlast;
  logic [1:0] s_msg_tuser;
  logic [ConnWidth-1:0] s_msg_tdest;
  logic msg_sts_valid;
  logic [ConnWidth-1:0] msg_sts_conn;
  btw_tcp_outcome_e msg_sts_outcome;
  logic [SeqWidth-1:0] msg_sts_seq;
  logic [MsgLenWidth:0] msg_sts_length;
  logic [NumConns-1:0] conn_ready;
  btw_tcp_count_t count;

  btw_tcp_view_if view ();
  btw_tcp_slot_if slot ();
  btw_tcp_bufwr_if bufwr ();
  btw_tcp_stop_if stop ();

  btw_tcp_msg_in dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_msg_tdata    (s_msg_tdata),
      .s_msg_tkeep    (s_msg_tkeep),
      .s_msg_tvalid   (s_msg_tvalid),
      .s_msg_tready   (s_msg_tready),
      .s_msg_tlast    (s_msg_tlast),
      .s_msg_tuser    (s_msg_tuser),
      .s_msg_tdest    (s_msg_tdest),
      .msg_sts_valid  (msg_sts_valid),
      .msg_sts_conn   (msg_sts_conn),
      .msg_sts_outcome(msg_sts_outcome),
      .msg_sts_seq    (msg_sts_seq),
      .msg_sts_length (msg_sts_length),
      .conn_ready     (conn_ready),
      .view           (view.msg_in),
      .slot           (slot.writer),
      .bufwr          (bufwr.src),
      .stop           (stop.msg_in),
      .count          (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // fields of the views that belong to units the bench does not play
  assign view.sch = '0;
  assign view.max = '0;
  assign view.msg_pending = '0;
  assign view.ack_sent = '0;
  assign view.snd_wnd = '0;
  assign view.state = '{default: StClosed};
  assign view.retries = '0;
  assign view.rcv_nxt = '0;
  assign view.ack_req = '0;
  assign view.tick = 1'b0;
  assign view.max_frame = '0;

  // results
  int checks;
  int errors;
  int cycle;

  // knobs
  int gap_pct;
  int offer_pct;
  int ack_pct;
  bit ack_freeze;
  int max_length;
  int long_pct;
  int hold_pct;
  int abort_pct;
  int lone_pct;
  int keep_error_pct;
  int held_error_pct;
  int decide_delay;
  int dest_mask;
  int dest_base;
  int data_mode;

  // app side
  beat_t app_q[$];
  bit presented;
  bit moved;

  // connection side
  int cs[Conns];
  logic [SeqWidth-1:0] una[Conns];
  logic [MssWidth-1:0] mss[Conns];
  logic [SeqWidth-1:0] iss[Conns];
  bit req_open[Conns];
  bit req_estab[Conns];
  bit req_stop[Conns];
  logic [MssWidth-1:0] estab_mss[Conns];

  // reference model of the unit, from the specification
  bit m_skip;
  int m_state;
  bit m_takes[Conns];
  bit m_opened[Conns];
  int m_epoch[Conns];
  logic [SeqWidth-1:0] m_nxt[Conns];
  logic [SeqWidth-1:0] m_first_data[Conns];
  logic [SeqWidth-1:0] m_write_end[Conns];
  byte unsigned m_ring[Conns][RingBytes];
  int mm_conn;
  bit mm_lost;
  bit mm_race;
  bit mm_grammar;
  bit mm_keep_error;
  bit mm_claimed;
  bit mm_done_sent;
  int mm_length;
  logic [SeqWidth-1:0] mm_first;
  byte unsigned mm_bytes[$];
  expect_t exp_q[$];
  landing_t land_q[$];
  int m_count[6];
  int dut_count[6];

  // payload slots and the send buffer as the other units see them
  int slot_state[NumSlots];
  int slot_busy[NumSlots];
  bit slot_claimed_last[NumSlots];
  logic [DataWidth-1:0] slot_beat[NumSlots][SlotBeats];
  bit done_due;
  int done_deadline;
  bit done_may_drop;
  bit drop_due;
  int drop_deadline;
  bit decide_due;
  int decide_deadline;
  bit decide_commit_any;
  bit decide_commit_expect;
  int held_slot;
  bit held_open;
  int held_conn;
  int held_epoch;
  logic [SeqWidth-1:0] held_end;
  byte unsigned buffer[Conns][RingBytes];
  bit phase;
  bit stop_answer_due[4];
  bit ready_takes[Conns];
  bit ready_room[Conns];

  // a word can reach the buffer after UNA has passed it, so bounds use an older UNA
  localparam int UnaDelay = 8;
  logic [SeqWidth-1:0] una_hist[Conns][UnaDelay];
  logic [SeqWidth-1:0] una_old[Conns];
  int open_cycle[Conns];
  int stop_answer_conn[4];

  // watchdog
  string phase_label;
  int phase_start;
  int phase_bound;

  // figures
  int max_write_latency;
  int max_ready_wait;
  int ready_wait;
  int messages;
  int commits;
  int total_count[6];
  int races;
  int early_decides;
  int resets;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0d] error: %s", cycle, what);
    end
  endfunction

  function automatic int rand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic bit keep_contiguous(input logic [KeepWidth-1:0] keep);
    return keep != '0 && (keep & (keep + 1'b1)) == '0;
  endfunction

  function automatic int keep_bytes(input logic [KeepWidth-1:0] keep);
    int n = 0;
    for (int b = 0; b < KeepWidth; b++) n += int'(keep[b]);
    return n;
  endfunction

  // ones' complement sum of big-endian 16-bit words
  function automatic logic [SumWidth-1:0] payload_sum(input byte unsigned bytes[$]);
    int unsigned acc = 0;
    for (int i = 0; i < bytes.size(); i += 2) begin
      acc += 32'({bytes[i], (i + 1 < bytes.size()) ? bytes[i+1] : 8'h00});
      acc = (acc & 32'hFFFF) + (acc >> 16);
    end
    return acc[SumWidth-1:0];
  endfunction

  function automatic int limit_of(input int c);
    return int'(mss[c]) < MaxMsgBytes ? int'(mss[c]) : MaxMsgBytes;
  endfunction

  function automatic bit in_committed(input int c, input logic [SeqWidth-1:0] seq);
    logic [SeqWidth-1:0] low;
    low = seq_lt(una[c], m_first_data[c]) ? m_first_data[c] : una[c];
    return m_opened[c] && seq_le(low, seq) && seq_lt(seq, m_nxt[c]);
  endfunction

  // message generation
  task automatic add_beat(input logic [DataWidth-1:0] data, input logic [KeepWidth-1:0] keep,
                          input bit last, input logic [1:0] user, input int dest, input int gap);
    beat_t b;
    b.data = data;
    b.keep = keep;
    b.last = last;
    b.user = user;
    b.dest = ConnWidth'(dest);
    b.gap  = gap;
    app_q.push_back(b);
  endtask

  function automatic int beat_gap();
    return chance(gap_pct) ? rand_range(1, 3) : 0;
  endfunction

  // mostly random bytes; ones and zeros drive the payload sum through its end-around carry
  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    data = {$urandom, $urandom};
    case (data_mode)
      1: data = '1;
      2: begin
        for (int w = 0; w < KeepWidth / 2; w++) begin
          logic [15:0] value;
          case ($urandom_range(
              4
          ))
            0: value = 16'hFFFF;
            1: value = 16'hFFFE;
            2: value = 16'h0001;
            3: value = 16'h0002;
            default: value = 16'h0000;
          endcase
          data[16*w+:16] = {value[7:0], value[15:8]};
        end
      end
      default: ;
    endcase
    return data;
  endfunction

  // ending: 0 commit, 1 hold, 2 abort; decision: 0 commit, 1 abort, 2 a beat without tlast
  task automatic send_message(input int conn, input int length, input int ending,
                              input int decision, input bit keep_error, input int gap0);
    int beats;
    int error_beat;
    logic [KeepWidth-1:0] keep;
    beats = ending == 2 ? (length + 7) / 8 + 1 : (length + 7) / 8;
    error_beat = keep_error ? rand_range(0, beats - 1) : -1;
    for (int b = 0; b < beats; b++) begin
      bit last = b == beats - 1;
      int gap = b == 0 ? gap0 : beat_gap();
      logic [1:0] user;
      keep = '1;
      user = 2'($urandom);
      if (last && ending == 2) begin
        keep = KeepWidth'($urandom);
        user = {1'($urandom_range(1)), 1'b1};
      end else if (last) begin
        int rest = length - 8 * b;
        keep = KeepWidth'((1 << rest) - 1);
        user = ending == 1 ? 2'b10 : 2'b00;
      end
      if (b == error_beat && !last) keep = ~KeepWidth'(1 << rand_range(0, 7));
      if (b == error_beat && last && ending != 2) begin
        case ($urandom_range(
            3
        ))
          0: keep = '0;
          1: keep = 8'h05;
          2: keep = 8'h81;
          default: keep = 8'hFE;
        endcase
      end
      add_beat(random_data(), keep, last, user, conn, gap);
    end
    if (ending == 1) begin
      int gap = rand_range(0, decide_delay);
      if (decision == 2) begin
        int tail = rand_range(0, 3);
        add_beat(random_data(), '1, 1'b0, 2'($urandom), rand_range(0, 7), gap);
        for (int t = 0; t < tail; t++)
        add_beat(random_data(), '1, 1'b0, 2'($urandom), 0, beat_gap());
        add_beat(random_data(), KeepWidth'($urandom), 1'b1, 2'($urandom), 0, beat_gap());
      end else begin
        add_beat(random_data(), KeepWidth'($urandom), 1'b1, {1'($urandom_range(1)), decision == 1},
                 rand_range(0, 7), gap);
      end
    end
  endtask

  // a committed message whose payload sum is 1 to 7, where the sum's end-around carry decides it
  task automatic send_small_sum(input int conn, input int length);
    byte unsigned bytes[$];
    logic [SumWidth-1:0] partial;
    int unsigned x;
    for (int i = 0; i < length - 2; i++) bytes.push_back(8'($urandom));
    partial = payload_sum(bytes);
    x = 32'(rand_range(1, 7)) + 32'(~partial);
    x = (x & 32'hFFFF) + (x >> 16);
    bytes.push_back(x[15:8]);
    bytes.push_back(x[7:0]);
    for (int b = 0; b < (length + 7) / 8; b++) begin
      logic [DataWidth-1:0] data = '0;
      int rest = length - 8 * b;
      bit last = rest <= 8;
      for (int i = 0; i < 8 && i < rest; i++) data[8*i+:8] = bytes[8*b+i];
      add_beat(data, last ? KeepWidth'((1 << rest) - 1) : '1, last, 2'b00, conn, 0);
    end
  endtask

  task automatic send_lone_abort(input int gap0);
    add_beat(random_data(), KeepWidth'($urandom), 1'b1, {1'($urandom_range(1)), 1'b1}, rand_range(
             0, 7), gap0);
  endtask

  task automatic random_message();
    int conn;
    int length;
    int ending;
    int decision;
    conn = (dest_base + int'($urandom_range(7))) & dest_mask;
    if (chance(lone_pct)) begin
      send_lone_abort(beat_gap());
      return;
    end
    length = chance(long_pct) ? rand_range(max_length, MaxMsgBytes + 40) :
        rand_range(1, max_length);
    ending = chance(hold_pct) ? 1 : chance(abort_pct) ? 2 : 0;
    if (ending == 2) length = 8 * ((length + 7) / 8);
    decision = chance(held_error_pct) ? 2 : int'($urandom_range(1));
    send_message(conn, length, ending, decision, chance(keep_error_pct), beat_gap());
  endtask

  task automatic wait_app_drained();
    while (app_q.size() != 0 || presented) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  task automatic wait_app_below(input int beats);
    while (app_q.size() > beats) @(negedge clk);
  endtask

  // app driver
  task automatic drive_app();
    if (presented && moved) begin
      void'(app_q.pop_front());
      presented = 1'b0;
    end
    if (!presented && app_q.size() != 0) begin
      if (app_q[0].gap > 0) begin
        app_q[0].gap--;
      end else begin
        presented = 1'b1;
      end
    end
    s_msg_tvalid = presented;
    if (presented) begin
      s_msg_tdata = app_q[0].data;
      s_msg_tkeep = app_q[0].keep;
      s_msg_tlast = app_q[0].last;
      s_msg_tuser = app_q[0].user;
      s_msg_tdest = app_q[0].dest;
    end else begin
      s_msg_tdata = random_data();
      s_msg_tkeep = KeepWidth'($urandom);
      s_msg_tlast = 1'($urandom_range(1));
      s_msg_tuser = 2'($urandom);
      s_msg_tdest = ConnWidth'($urandom);
    end
  endtask

  always @(negedge clk) drive_app();

  // connection unit: opens, establishment, acknowledgements and stops
  task automatic drive_conn();
    int opened;
    int established;
    view.open_valid = 1'b0;
    view.estab_valid = 1'b0;
    opened = -1;
    established = -1;
    if (rst_n) begin
      for (int c = 0; c < Conns; c++) begin
        if (req_open[c] && opened < 0 && cs[c] == CsClosed) opened = c;
        else if (req_estab[c] && established < 0 && cs[c] == CsOpened) established = c;
      end
      if (opened >= 0) begin
        req_open[opened] = 1'b0;
        iss[opened] = $urandom;
        view.cfg[opened].iss = iss[opened];
        una[opened] = iss[opened];
        mss[opened] = MssWidth'(DefaultMss);
        cs[opened] = CsOpened;
        view.open_valid = 1'b1;
        view.open_conn = ConnWidth'(opened);
      end
      if (established >= 0) begin
        req_estab[established] = 1'b0;
        una[established] = iss[established] + 1'b1;
        mss[established] = estab_mss[established];
        cs[established] = CsEstab;
        view.estab_valid = 1'b1;
        view.estab_conn = ConnWidth'(established);
      end

      // a stop is held until taken
      if (stop.valid && stop.ready) stop.valid = 1'b0;
      if (!stop.valid) begin
        for (int c = 0; c < Conns; c++) begin
          if (req_stop[c] && !stop.valid && (cs[c] == CsEstab || cs[c] == CsOpened)) begin
            req_stop[c] = 1'b0;
            stop.valid = 1'b1;
            stop.conn_id = ConnWidth'(c);
            stop.kind = btw_tcp_stop_e'($urandom_range(2));
            cs[c] = CsStopped;
          end
        end
      end

      // acknowledgements move UNA toward NXT
      for (int c = 0; c < Conns; c++) begin
        if ((cs[c] == CsEstab || cs[c] == CsStopped) && !ack_freeze && chance(ack_pct)) begin
          int behind = int'(view.nxt[c] - una[c]);
          if (behind > 0 && behind <= RingBytes) una[c] += SeqWidth'(rand_range(0, behind));
        end
        view.una[c] = una[c];
        view.mss[c] = mss[c];
      end
    end
  endtask

  always @(negedge clk) drive_conn();

  // transmit unit: slot offers; send buffer: write cycles
  task automatic drive_slots_and_buffer();
    int free_slots[$];
    slot.offer = 1'b0;
    if (!rst_n) begin
      bufwr.ready = 1'b0;
      phase = 1'b0;
    end else begin
      phase = !phase;
      bufwr.ready = phase;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_state[s] == 2 && slot_busy[s] > 0) slot_busy[s]--;
        if (slot_state[s] == 2 && slot_busy[s] == 0) slot_state[s] = 0;
        if (slot_state[s] == 0 && !slot_claimed_last[s]) free_slots.push_back(s);
      end
      if (free_slots.size() != 0 && chance(offer_pct)) begin
        slot.offer = 1'b1;
        slot.offer_slot = SlotIdWidth'(free_slots[$urandom_range(free_slots.size()-1)]);
      end
    end
  endtask

  always @(negedge clk) drive_slots_and_buffer();

  // reference model and checks, on the values before each edge
  task automatic message_end(input bit aborted, input bit held_error);
    expect_t e;
    int limit;
    limit   = limit_of(mm_conn);
    e.conn  = mm_conn;
    e.epoch = m_epoch[mm_conn];
    e.race  = !mm_lost && mm_race;
    races += int'(e.race);
    e.outcome = mm_lost ? int'(MsgRejConn) : mm_grammar ? int'(MsgRejGrammar) :
        mm_length > limit ? int'(MsgRejLength) : aborted ? int'(MsgAbort) : int'(MsgCommit);
    e.length = mm_length > 2047 ? 2047 : mm_length;
    e.length_known = !mm_keep_error;
    e.end_cycle = cycle;
    e.seq_known = m_opened[mm_conn];
    e.seq = e.outcome == int'(MsgCommit) ? mm_first : m_nxt[mm_conn];
    e.bytes = mm_bytes;
    if (held_error) e.outcome = mm_lost ? int'(MsgRejConn) : int'(MsgRejGrammar);
    if (e.outcome == int'(MsgCommit) && m_opened[mm_conn]) begin
      landing_t l;
      for (int i = 0; i < mm_bytes.size(); i++) begin
        m_ring[mm_conn][(m_nxt[mm_conn]+SeqWidth'(i))%RingBytes] = mm_bytes[i];
      end
      l.conn = mm_conn;
      l.epoch = m_epoch[mm_conn];
      l.seq = m_nxt[mm_conn];
      l.length = mm_bytes.size();
      l.end_cycle = cycle;
      land_q.push_back(l);
      m_nxt[mm_conn] += SeqWidth'(mm_bytes.size());
    end
    exp_q.push_back(e);
    messages++;
    m_state = Idle;
  endtask

  task automatic grammar_error(input bit keep_error);
    m_count[4]++;
    mm_grammar = 1'b1;
    if (keep_error) mm_keep_error = 1'b1;
  endtask

  // a stop that meets a commit may go either way; the model follows the status
  task automatic check_status();
    expect_t e;
    bit ok;
    int outcome;
    if (exp_q.size() == 0) begin
      check(0, $sformatf(
            "status with no message ended: conn %0d outcome %0d", msg_sts_conn, msg_sts_outcome));
      return;
    end
    e = exp_q.pop_front();
    outcome = int'(msg_sts_outcome);
    ok = int'(msg_sts_conn) == e.conn &&
        (outcome == e.outcome || e.race && outcome == int'(MsgRejConn)) &&
        (!e.seq_known || msg_sts_seq == e.seq) &&
        (!e.length_known || int'(msg_sts_length) == e.length) &&
        cycle - e.end_cycle <= StatusDeadline;
    check(ok, $sformatf(
          "status conn %0d outcome %0d seq %h length %0d, expected conn %0d outcome %0d%s seq %h length %0d, %0d cycles after its end",
          msg_sts_conn,
          outcome,
          msg_sts_seq,
          msg_sts_length,
          e.conn,
          e.outcome,
          e.race ? " or REJ_CONN" : "",
          e.seq,
          e.length,
          cycle - e.end_cycle
          ));
    if (outcome >= 0 && outcome < 4) m_count[outcome]++;
    if (e.race && outcome == int'(MsgRejConn) && e.outcome == int'(MsgCommit) &&
        m_epoch[e.conn] == e.epoch) begin
      m_nxt[e.conn] = e.seq;
      for (int i = land_q.size() - 1; i >= 0; i--) begin
        if (land_q[i].conn == e.conn && land_q[i].seq == e.seq) land_q.delete(i);
      end
      foreach (exp_q[i]) begin
        if (exp_q[i].conn == e.conn && exp_q[i].epoch == e.epoch) exp_q[i].seq = e.seq;
      end
    end
    if (outcome == int'(MsgCommit)) commits++;
  endtask

  task automatic check_slot_done();
    int s;
    int beats;
    logic [SumWidth-1:0] sum;
    bit same;
    s = int'(slot.done_slot);
    check(done_due, "done with none expected");
    if (!done_due) return;
    done_due = 1'b0;
    check(slot_state[s] == 1, "done for a slot the unit does not hold");
    check(int'(slot.done_length) == mm_bytes.size(), $sformatf(
          "done length %0d, expected %0d", slot.done_length, mm_bytes.size()));
    sum = payload_sum(mm_bytes);
    check(slot.done_sum == sum, $sformatf("done sum %h, expected %h", slot.done_sum, sum));
    check(slot.done_held == (m_state == Held), "done held flag wrong");
    beats = (mm_bytes.size() + 7) / 8;
    same  = 1'b1;
    for (int i = 0; i < mm_bytes.size(); i++) begin
      if (slot_beat[s][i/8][8*(i%8)+:8] != mm_bytes[i]) same = 1'b0;
    end
    for (int i = mm_bytes.size(); i < 8 * beats; i++) begin
      if (slot_beat[s][i/8][8*(i%8)+:8] != 8'h00) same = 1'b0;
    end
    check(same, $sformatf("slot %0d payload differs from the message", s));
    mm_done_sent = 1'b1;
    if (slot.done_held) begin
      slot_state[s] = 3;
      held_slot = s;
      held_open = 1'b1;
      held_conn = mm_conn;
      held_epoch = m_epoch[mm_conn];
      held_end = mm_first + SeqWidth'(mm_bytes.size());
    end else begin
      slot_state[s] = 2;
      slot_busy[s]  = rand_range(0, 12);
    end
  endtask

  task automatic check_buffer_write();
    int c;
    int word;
    bit ok;
    logic [SeqWidth-1:0] seq;
    logic [SeqWidth-1:0] word_seq;
    c = int'(bufwr.addr[BufAddrWidth-1-:ConnWidth]);
    word = int'(bufwr.addr[BufConnAddrWidth-1:0]);
    ok = 1'b1;
    word_seq = (una_old[c] & ~SeqWidth'(BufWordBytes - 1)) + SeqWidth'((word * BufWordBytes -
        int'(una_old[c] % RingBytes & ~(BufWordBytes - 1)) + RingBytes) % RingBytes);
    for (int l = 0; l < BufWordBytes; l++) begin
      int pos = word * BufWordBytes + l;
      seq = una[c] + SeqWidth'((pos - int'(una[c] % RingBytes) + RingBytes) % RingBytes);
      if (in_committed(c, seq) && bufwr.data[8*l+:8] != m_ring[c][pos]) ok = 1'b0;
      buffer[c][pos] = bufwr.data[8*l+:8];
    end
    check(ok, $sformatf("buffer word %0d of conn %0d overwrote committed bytes", word, c));
    check(cycle - open_cycle[c] <= WriteBound || seq_lt(word_seq, m_write_end[c]), $sformatf(
          "buffer word %0d of conn %0d at %h lies past %h, the allowed end (UNA %h, NXT %h)",
          word,
          c,
          word_seq,
          m_write_end[c],
          una[c],
          m_nxt[c]
          ));
  endtask

  task automatic check_landings();
    for (int i = 0; i < land_q.size(); i++) begin
      landing_t l = land_q[i];
      bit whole = 1'b1;
      if (m_epoch[l.conn] != l.epoch) begin
        land_q.delete(i);
        i--;
        continue;
      end
      for (int b = 0; b < l.length; b++) begin
        int pos = int'((l.seq + SeqWidth'(b)) % RingBytes);
        if (buffer[l.conn][pos] != m_ring[l.conn][pos]) whole = 1'b0;
      end
      if (whole) begin
        if (cycle - l.end_cycle > max_write_latency) max_write_latency = cycle - l.end_cycle;
        land_q.delete(i);
        i--;
      end else begin
        check(cycle - l.end_cycle <= WriteBound, $sformatf(
              "conn %0d bytes from %h not in the buffer %0d cycles after the commit",
              l.conn,
              l.seq,
              WriteBound
              ));
        if (cycle - l.end_cycle > WriteBound) begin
          land_q.delete(i);
          i--;
        end
      end
    end
  endtask

  task automatic model_reset();
    m_skip  = 1'b1;
    m_state = Idle;
    for (int c = 0; c < Conns; c++) begin
      m_takes[c]  = 1'b0;
      m_opened[c] = 1'b0;
      m_epoch[c]++;
      m_nxt[c] = '0;
      m_write_end[c] = '0;
    end
    exp_q.delete();
    land_q.delete();
    for (int i = 0; i < 6; i++) begin
      m_count[i]   = 0;
      dut_count[i] = 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      slot_state[s] = 0;
      slot_claimed_last[s] = 1'b0;
    end
    done_due   = 1'b0;
    drop_due   = 1'b0;
    decide_due = 1'b0;
    held_open  = 1'b0;
    for (int i = 0; i < 4; i++) stop_answer_due[i] = 1'b0;
    ready_wait = 0;
  endtask

  task automatic check_cycle();
    bit stop_taken;
    int stop_c;
    bit first_moves;
    btw_tcp_count_t other;
    cycle++;

    if (!rst_n) begin
      model_reset();
      moved = 1'b0;
      for (int c = 0; c < Conns; c++) begin
        ready_takes[c] = 1'b0;
        ready_room[c]  = 1'b0;
      end
    end else begin
      stop_taken = stop.valid && stop.ready;
      stop_c = int'(stop.conn_id);
      moved = s_msg_tvalid && s_msg_tready;

      // conn_ready lags its conditions by at most a cycle
      for (int c = 0; c < Conns; c++) begin
        bit race_open = 1'b0;
        bit room_now = int'(m_nxt[c] - una[c]) <= RoomLimit;
        foreach (exp_q[i]) if (exp_q[i].conn == c && exp_q[i].race) race_open = 1'b1;
        check(
            race_open || !conn_ready[c] || (m_takes[c] || ready_takes[c]) && (room_now || ready_room[c]),
            $sformatf("conn %0d ready without taking messages or without room", c));
        check(
            race_open || conn_ready[c] || !(m_takes[c] && ready_takes[c] && room_now && ready_room[c]),
            $sformatf("conn %0d not ready while taking messages with room", c));
        ready_takes[c] = m_takes[c];
        ready_room[c]  = room_now;
      end

      // counters
      other = count;
      other.msg_commit = 1'b0;
      other.msg_abort = 1'b0;
      other.msg_rej_conn = 1'b0;
      other.msg_rej_length = 1'b0;
      other.msg_grammar = 1'b0;
      other.msg_lone_abort = 1'b0;
      check(other == '0, "a counter outside the message unit's own pulses");
      dut_count[0] += int'(count.msg_commit);
      dut_count[1] += int'(count.msg_abort);
      dut_count[2] += int'(count.msg_rej_conn);
      dut_count[3] += int'(count.msg_rej_length);
      dut_count[4] += int'(count.msg_grammar);
      dut_count[5] += int'(count.msg_lone_abort);

      // statuses first, so a race is settled before this cycle's beat
      if (msg_sts_valid) check_status();
      if (exp_q.size() != 0) begin
        check(cycle - exp_q[0].end_cycle <= StatusDeadline, $sformatf(
              "no status %0d cycles after a message ended", cycle - exp_q[0].end_cycle));
        if (cycle - exp_q[0].end_cycle > StatusDeadline) void'(exp_q.pop_front());
      end

      // views
      for (int c = 0; c < Conns; c++) begin
        bit race_open = 1'b0;
        foreach (exp_q[i]) if (exp_q[i].conn == c && exp_q[i].race) race_open = 1'b1;
        if (!race_open) begin
          check(view.nxt[c] == m_nxt[c], $sformatf(
                "conn %0d NXT %h, expected %h", c, view.nxt[c], m_nxt[c]));
        end
        check(view.takes[c] == m_takes[c], $sformatf(
              "conn %0d takes %0d, expected %0d", c, view.takes[c], m_takes[c]));
      end

      for (int c = 0; c < Conns; c++) begin
        una_old[c] = una_hist[c][UnaDelay-1];
        for (int i = UnaDelay - 1; i > 0; i--) una_hist[c][i] = una_hist[c][i-1];
        una_hist[c][0] = una[c];
        if (view.open_valid && int'(view.open_conn) == c) begin
          for (int i = 0; i < UnaDelay; i++) una_hist[c][i] = view.cfg[c].iss;
        end
      end

      // send buffer and the bytes of each commit
      if (bufwr.valid && bufwr.ready) check_buffer_write();
      check_landings();

      // slot writes, done, drop and decide
      if (slot.wr_valid) begin
        int s = int'(slot.wr_slot);
        check(slot_state[s] == 1, "slot beat to a slot the unit does not hold");
        slot_beat[s][slot.wr_index] = slot.wr_data;
      end
      if (slot.done) check_slot_done();
      if (done_due && cycle > done_deadline) begin
        check(done_may_drop && !drop_due, "no done after a message's data end");
        done_due = 1'b0;
      end
      if (slot.drop) begin
        int s = int'(slot.drop_slot);
        check(drop_due || done_due && done_may_drop, "drop with none expected");
        check(slot_state[s] == 1, "drop of a slot the unit does not hold");
        slot_state[s] = 0;
        drop_due = 1'b0;
        done_due = 1'b0;
      end
      if (drop_due && cycle > drop_deadline) begin
        check(0, "no drop for a failed message");
        drop_due = 1'b0;
      end
      if (slot.decide) begin
        check(held_open && int'(slot.decide_slot) == held_slot, "decide with no held message");
        check(decide_commit_any || slot.decide_commit == decide_commit_expect || !decide_due,
              "decide commit flag wrong");
        check(decide_due || !slot.decide_commit, "early decide with commit");
        // the transmit unit rolls SCH back on this edge, and SPEC must not go first
        if (held_open && !slot.decide_commit && m_epoch[held_conn] == held_epoch) begin
          check(view.spec[held_conn] == held_end, $sformatf(
                "conn %0d SPEC %h at an abort decide, expected the held message's end %h",
                held_conn, view.spec[held_conn], held_end));
        end
        if (held_open) slot_state[held_slot] = 2;
        slot_busy[held_slot] = rand_range(0, 6);
        held_open = 1'b0;
        decide_due = 1'b0;
      end
      if (decide_due && cycle > decide_deadline) begin
        check(0, "no decide for a held message");
        decide_due = 1'b0;
      end
      for (int s = 0; s < NumSlots; s++) slot_claimed_last[s] = 1'b0;

      // stop answers
      for (int i = 3; i > 0; i--) begin
        stop_answer_due[i]  = stop_answer_due[i-1];
        stop_answer_conn[i] = stop_answer_conn[i-1];
      end
      stop_answer_due[0] = 1'b0;
      if (stop.done) begin
        bit found = 1'b0;
        for (int i = 1; i < 4; i++) begin
          if (!found && stop_answer_due[i] && stop_answer_conn[i] == int'(stop.done_conn)) begin
            found = 1'b1;
            stop_answer_due[i] = 1'b0;
          end
        end
        check(found, "stop answer with no stop taken 1 to 3 cycles before");
        check(stop.done_nxt == m_nxt[stop.done_conn], $sformatf(
              "stop answer NXT %h, expected %h", stop.done_nxt, m_nxt[stop.done_conn]));
      end
      check(!stop_answer_due[3], "stop not answered within 3 cycles");

      // acceptance of a first beat
      first_moves = 1'b0;
      if (s_msg_tvalid && !m_skip) begin
        if (m_state != Idle) begin
          check(s_msg_tready, "a beat after the first waits");
        end else if (s_msg_tlast && s_msg_tuser[0] || !m_takes[s_msg_tdest]) begin
          check(s_msg_tready, "a lone abort or a first beat of a dead connection waits");
        end else begin
          bit room = int'(m_nxt[s_msg_tdest] - una[s_msg_tdest]) <= RoomLimit;
          if (s_msg_tready) check(room && slot.offer, "first beat taken without room or a slot");
          if (room && slot.offer && !s_msg_tready) ready_wait++;
          else ready_wait = 0;
          if (ready_wait > max_ready_wait) max_ready_wait = ready_wait;
          check(ready_wait <= WaitBound, "first beat waits with room and a slot offered");
        end
      end

      // claims
      first_moves = moved && !m_skip && m_state == Idle && !(s_msg_tlast && s_msg_tuser[0]);
      check(slot.claim == (first_moves && m_takes[s_msg_tdest]),
            "claim disagrees with the first beat");
      if (slot.claim) begin
        int s = int'(slot.offer_slot);
        check(
            slot.claim_kind == SlotMessage && slot.claim_length == '0 &&
              int'(slot.claim_conn) == int'(s_msg_tdest) && slot.claim_seq == m_nxt[s_msg_tdest],
            "claim fields wrong");
        slot_state[s] = 1;
        slot_claimed_last[s] = 1'b1;
        for (int i = 0; i < SlotBeats; i++) slot_beat[s][i] = 'x;
      end

      // grammar
      if (m_skip) begin
        if (!s_msg_tvalid || s_msg_tlast) m_skip = 1'b0;
      end else begin
        if ((m_state == Body || m_state == Held) && !m_takes[mm_conn]) mm_lost = 1'b1;
        if (moved) begin
          bit abort_flag = s_msg_tuser[0];
          bit hold_flag = s_msg_tuser[1];
          bit data_beat = 1'b0;
          case (m_state)
            Discard: begin
              if (s_msg_tlast) m_state = Idle;
            end
            Held: begin
              if (stop_taken && stop_c == mm_conn && !mm_lost) mm_race = 1'b1;
              if (mm_done_sent && held_open) begin
                decide_due = 1'b1;
                decide_deadline = cycle + 1;
                decide_commit_expect = s_msg_tlast && !abort_flag && !mm_lost;
                decide_commit_any = mm_race && s_msg_tlast && !abort_flag;
              end
              if (s_msg_tlast) begin
                message_end(abort_flag, 1'b0);
              end else begin
                grammar_error(1'b0);
                message_end(1'b1, 1'b1);
                m_state = Discard;
              end
            end
            Idle: begin
              if (s_msg_tlast && abort_flag) begin
                m_count[5]++;
              end else begin
                mm_conn = int'(s_msg_tdest);
                mm_lost = !m_takes[mm_conn];
                mm_race = 1'b0;
                mm_grammar = 1'b0;
                mm_keep_error = 1'b0;
                mm_claimed = m_takes[mm_conn];
                mm_done_sent = 1'b0;
                mm_length = 0;
                mm_first = m_nxt[mm_conn];
                mm_bytes.delete();
                if (mm_claimed && seq_lt(
                        m_write_end[mm_conn], mm_first + SeqWidth'(limit_of(mm_conn))
                    )) begin
                  m_write_end[mm_conn] = mm_first + SeqWidth'(limit_of(mm_conn));
                end
                m_state   = Body;
                data_beat = 1'b1;
              end
            end
            default: data_beat = 1'b1;
          endcase
          if (data_beat) begin
            bit ends = s_msg_tlast;
            if (stop_taken && stop_c == mm_conn && !mm_lost && ends) mm_race = 1'b1;
            if (!ends) begin
              if (s_msg_tkeep != '1) grammar_error(1'b1);
            end else if (!abort_flag && !keep_contiguous(s_msg_tkeep)) begin
              grammar_error(1'b1);
            end
            if (!(ends && abort_flag)) begin
              for (int b = 0; b < KeepWidth; b++) begin
                if (s_msg_tkeep[b] || !ends) begin
                  if (mm_bytes.size() < MaxMsgBytes) mm_bytes.push_back(s_msg_tdata[8*b+:8]);
                  mm_length++;
                end
              end
            end
            if (ends) begin
              bit ok = !mm_lost && !mm_grammar && mm_length <= limit_of(mm_conn);
              bit hold = !abort_flag && hold_flag;
              if (mm_claimed) begin
                if (abort_flag) begin
                  drop_due = 1'b1;
                  drop_deadline = cycle + 3;
                end else if (ok && !mm_race && !(hold && stop_taken && stop_c == mm_conn)) begin
                  done_due = 1'b1;
                  done_may_drop = 1'b0;
                  done_deadline = cycle + 1;
                end else if (ok) begin
                  done_due = 1'b1;
                  done_may_drop = 1'b1;
                  done_deadline = cycle + 1;
                end else begin
                  drop_due = 1'b1;
                  drop_deadline = cycle + 3;
                end
              end
              if (hold) m_state = Held;
              else message_end(abort_flag, 1'b0);
            end
          end
        end else if (m_state == Held && held_open && !decide_due &&
                     (stop_taken && stop_c == mm_conn || !m_takes[mm_conn])) begin
          decide_due = 1'b1;
          decide_deadline = cycle + 2;
          early_decides++;
          decide_commit_expect = 1'b0;
          decide_commit_any = 1'b0;
        end
      end

      // connection events take effect at this edge
      if (stop_taken) begin
        stop_answer_due[0]  = 1'b1;
        stop_answer_conn[0] = stop_c;
      end
      for (int c = 0; c < Conns; c++) begin
        bit open_now = view.open_valid && int'(view.open_conn) == c;
        if (open_now) begin
          m_opened[c] = 1'b1;
          m_epoch[c]++;
          m_nxt[c] = view.cfg[c].iss + 1'b1;
          m_first_data[c] = m_nxt[c];
          m_write_end[c] = m_nxt[c];
          open_cycle[c] = cycle;
          foreach (exp_q[i]) if (exp_q[i].conn == c) exp_q[i].race = 1'b0;
        end
        if (stop_taken && stop_c == c || open_now) m_takes[c] = 1'b0;
        else if (view.estab_valid && int'(view.estab_conn) == c) m_takes[c] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) check_cycle();

  // counters agree once the pipeline is quiet
  task automatic check_counters(input string phase_name);
    string names[6] = '{"commit", "abort", "rej_conn", "rej_length", "grammar", "lone_abort"};
    for (int i = 0; i < 6; i++) begin
      check(dut_count[i] == m_count[i], $sformatf(
            "%s: counter msg_%s %0d, expected %0d", phase_name, names[i], dut_count[i], m_count[i]
            ));
      total_count[i] += m_count[i];
      m_count[i]   = 0;
      dut_count[i] = 0;
    end
  endtask

  task automatic do_reset(input int cycles, input bit cut);
    @(negedge clk);
    rst_n = 1'b0;
    if (cut) begin
      app_q.delete();
      presented = 1'b0;
      s_msg_tvalid = 1'b0;
    end
    for (int c = 0; c < Conns; c++) begin
      cs[c] = CsClosed;
      una[c] = '0;
      mss[c] = MssWidth'(DefaultMss);
      req_open[c] = 1'b0;
      req_estab[c] = 1'b0;
      req_stop[c] = 1'b0;
      view.una[c] = '0;
      view.mss[c] = mss[c];
    end
    stop.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic bring_up(input int c, input int conn_mss);
    if (cs[c] != CsClosed) begin
      if (cs[c] != CsStopped) req_stop[c] = 1'b1;
      while (cs[c] != CsStopped) @(negedge clk);
      @(negedge clk);
      cs[c] = CsClosed;
    end
    estab_mss[c] = MssWidth'(conn_mss);
    req_open[c]  = 1'b1;
    while (cs[c] != CsOpened) @(negedge clk);
    repeat (rand_range(1, 4)) @(negedge clk);
    req_estab[c] = 1'b1;
    while (cs[c] != CsEstab) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic start_phase(input string name, input int bound);
    phase_label = name;
    phase_start = cycle;
    phase_bound = bound;
  endtask

  task automatic default_knobs();
    gap_pct = 0;
    offer_pct = 100;
    ack_pct = 50;
    ack_freeze = 1'b0;
    max_length = 64;
    long_pct = 0;
    hold_pct = 0;
    abort_pct = 0;
    lone_pct = 0;
    keep_error_pct = 0;
    held_error_pct = 0;
    decide_delay = 4;
    dest_mask = 7;
    dest_base = 0;
    data_mode = 0;
  endtask

  task automatic settle(input string phase_name);
    wait_app_drained();
    repeat (WriteBound + 4) @(negedge clk);
    check_counters(phase_name);
    $display("[%0d] %s: %0d messages so far, %0d committed, %0d checks, %0d errors", cycle,
             phase_name, messages, commits, checks, errors);
  endtask

  // directed: every alignment and short length on one connection
  task automatic test_alignment();
    start_phase("alignment", 40000);
    default_knobs();
    dest_mask = 0;
    bring_up(0, DefaultMss);
    for (int lane = 0; lane < 16; lane++) begin
      for (int length = 1; length <= 40; length++) begin
        send_message(0, length, 0, 0, 1'b0, 0);
        wait_app_below(8);
      end
    end
    for (int mode = 1; mode <= 2; mode++) begin
      data_mode = mode;
      for (int length = 1; length <= 200; length += 3) begin
        send_message(0, length, 0, 0, 1'b0, 0);
        wait_app_below(8);
      end
    end
    data_mode = 0;
    for (int length = 2; length <= 64; length += 2) begin
      send_small_sum(0, length);
      wait_app_below(8);
    end
    gap_pct   = 30;
    offer_pct = 40;
    repeat (300) begin
      send_message(0, rand_range(1, 80), 0, 0, 1'b0, beat_gap());
      wait_app_below(8);
    end
    settle("alignment");
  endtask

  // directed: the three endings, lone aborts and grammar errors
  task automatic test_endings();
    start_phase("endings", 12000);
    default_knobs();
    dest_mask = 1;
    bring_up(1, DefaultMss);
    for (int ending = 0; ending < 3; ending++) begin
      for (int decision = 0; decision < 3; decision++) begin
        for (int length = 1; length <= 24; length++) begin
          int l = ending == 2 ? 8 * ((length + 7) / 8) : length;
          send_message(1, l, ending, decision, 1'b0, 0);
          send_message(0, l, ending, decision, 1'b0, 0);
          wait_app_below(8);
        end
      end
    end
    for (int i = 0; i < 40; i++) begin
      send_lone_abort(i % 2);
      send_message(1, rand_range(1, 40), rand_range(0, 1), rand_range(0, 2), 1'b1, 0);
      wait_app_below(8);
    end
    settle("endings");
  endtask

  // directed: the length limit of 512 bytes and of a small venue MSS
  task automatic test_lengths();
    start_phase("lengths", 4000);
    default_knobs();
    bring_up(2, 100);
    bring_up(3, 1460);
    send_message(2, 99, 0, 0, 1'b0, 0);
    send_message(2, 100, 0, 0, 1'b0, 0);
    send_message(2, 101, 0, 0, 1'b0, 0);
    send_message(2, 100, 1, 0, 1'b0, 0);
    send_message(2, 101, 1, 0, 1'b0, 0);
    send_message(2, 300, 0, 0, 1'b0, 0);
    send_message(3, 511, 0, 0, 1'b0, 0);
    send_message(3, 512, 0, 0, 1'b0, 0);
    send_message(3, 513, 0, 0, 1'b0, 0);
    send_message(3, 512, 1, 0, 1'b0, 0);
    send_message(3, 513, 1, 0, 1'b0, 0);
    send_message(3, 520, 2, 1, 1'b0, 0);
    send_message(3, 2100, 0, 0, 1'b0, 0);
    send_message(3, 512, 0, 0, 1'b0, 0);
    settle("lengths");
  endtask

  // directed: the first beat waits for room, down to a buffer filled exactly
  task automatic test_room();
    int c = 4;
    start_phase("room", 6000);
    default_knobs();
    bring_up(c, DefaultMss);
    ack_freeze = 1'b1;
    while (int'(view.nxt[c] - una[c]) <= RoomLimit - 512) begin
      send_message(c, 512, 0, 0, 1'b0, 0);
      wait_app_drained();
    end
    send_message(c, RoomLimit - int'(view.nxt[c] - una[c]), 0, 0, 1'b0, 0);
    wait_app_drained();
    check(int'(view.nxt[c] - una[c]) == RoomLimit, "buffer not filled to the room limit");
    send_message(c, 512, 0, 0, 1'b0, 0);
    wait_app_drained();
    check(int'(view.nxt[c] - una[c]) == RoomLimit + 512,
          "message refused at exactly 528 bytes free");
    send_message(c, 8, 0, 0, 1'b0, 0);
    send_message(5, 8, 0, 0, 1'b0, 0);
    repeat (40) @(negedge clk);
    check(presented && app_q.size() == 2, "first beat taken without room");
    una[c] = view.nxt[c] - SeqWidth'(RoomLimit + 1);
    repeat (40) @(negedge clk);
    check(presented && app_q.size() == 2, "first beat taken with 527 bytes free");
    una[c] = view.nxt[c] - SeqWidth'(RoomLimit);
    wait_app_drained();

    // a held message that commits moves NXT at its decision, and the next first beat must see it
    una[c] = view.nxt[c] - SeqWidth'(RoomLimit - 511);
    repeat (4) @(negedge clk);
    send_message(c, 512, 1, 0, 1'b0, 0);
    send_message(c, 8, 0, 0, 1'b0, 0);
    repeat (120) @(negedge clk);
    check(presented && app_q.size() == 1, "first beat after a held commit taken without room");
    una[c] = view.nxt[c] - SeqWidth'(RoomLimit);
    wait_app_drained();
    ack_freeze = 1'b0;
    settle("room");
  endtask

  // directed: a dead connection never blocks the others
  task automatic test_dead_connection();
    start_phase("dead connection", 1000);
    default_knobs();
    offer_pct = 0;
    for (int i = 0; i < 20; i++) send_message(6, rand_range(1, 64), 0, 0, 1'b0, 0);
    send_lone_abort(0);
    wait_app_drained();
    check(app_q.size() == 0, "messages of a dead connection waited for a slot");
    offer_pct = 100;
    settle("dead connection");
  endtask

  // directed: a stop at each offset from a committing, holding and decision beat
  task automatic test_stop_race();
    start_phase("stop race", 4000);
    default_knobs();
    for (int offset = -3; offset <= 3; offset++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int beats;
        bring_up(7, DefaultMss);
        wait_app_drained();
        send_message(7, 24, kind == 0 ? 0 : 1, 0, 1'b0, 0);
        beats = kind == 2 ? 4 : 3;
        if (kind == 2) app_q[3].gap = 3;
        while (!presented) @(negedge clk);
        repeat (beats - 1 + offset + (kind == 2 ? 3 : 0)) @(negedge clk);
        req_stop[7] = 1'b1;
        wait_app_drained();
        send_message(7, 16, 0, 0, 1'b0, 0);
        wait_app_drained();
      end
    end
    settle("stop race");
  endtask

  // random traffic with stops, reopens, backpressure and resets in mid-message
  task automatic test_random(input int rounds, input bit with_resets);
    start_phase(with_resets ? "random with resets" : "random", 2000 + 60 * rounds);
    default_knobs();
    for (int c = 0; c < Conns; c++)
      if (cs[c] != CsEstab) bring_up(c, chance(30) ? rand_range(1, 600) : DefaultMss);
    gap_pct = 20;
    offer_pct = 50;
    ack_pct = 30;
    max_length = 128;
    long_pct = 3;
    hold_pct = 30;
    abort_pct = 15;
    lone_pct = 3;
    keep_error_pct = 3;
    held_error_pct = 8;
    decide_delay = 6;
    for (int r = 0; r < rounds; r++) begin
      random_message();
      wait_app_below(6);
      if (chance(2)) begin
        int c = rand_range(0, Conns - 1);
        if (cs[c] == CsEstab) req_stop[c] = 1'b1;
      end
      for (int c = 0; c < Conns; c++) begin
        if (cs[c] == CsStopped && chance(5)) begin
          cs[c] = CsClosed;
          estab_mss[c] = chance(30) ? MssWidth'(rand_range(1, 600)) : MssWidth'(DefaultMss);
          req_open[c] = 1'b1;
        end else if (cs[c] == CsOpened && chance(20)) begin
          req_estab[c] = 1'b1;
        end
      end
      ack_freeze = r % 400 > 300;
      if (with_resets && chance(1)) begin
        for (int i = 0; i < 6; i++) total_count[i] += m_count[i];
        resets++;
        do_reset(rand_range(1, 4), chance(50));
        if (chance(50)) send_lone_abort(0);
        for (int c = 0; c < Conns; c++) begin
          estab_mss[c] = MssWidth'(DefaultMss);
          req_open[c]  = 1'b1;
          req_estab[c] = 1'b1;
        end
      end
    end
    settle(with_resets ? "random with resets" : "random");
  endtask

  // A phase's cycle budget is about four times its usual length, so that a
  // hang fails the run by itself.
  always @(posedge clk) begin
    if (phase_bound > 0 && cycle - phase_start > phase_bound) begin
      $display("[%0d] error: phase %s did not finish in %0d cycles, %0d beats queued", cycle,
               phase_label, phase_bound, app_q.size());
      $display("%0d passed, %0d failed", checks - errors, errors + 1);
      $fatal(1, "msg_in unit test hung");
    end
  end

  initial begin
    int rounds;
    rounds = 4000;
    void'($value$plusargs("rounds=%d", rounds));
    rst_n = 1'b0;
    s_msg_tvalid = 1'b0;
    presented = 1'b0;
    moved = 1'b0;
    for (int c = 0; c < Conns; c++) begin
      view.cfg[c] = '0;
      m_epoch[c]  = 0;
    end
    view.open_valid = 1'b0;
    view.open_conn = '0;
    view.estab_valid = 1'b0;
    view.estab_conn = '0;
    stop.valid = 1'b0;
    stop.kind = StopClose;
    stop.conn_id = '0;
    bufwr.ready = 1'b0;
    slot.offer = 1'b0;
    slot.offer_slot = '0;
    default_knobs();
    do_reset(4, 1'b0);

    test_alignment();
    test_endings();
    test_lengths();
    test_room();
    test_dead_connection();
    test_stop_race();
    test_random(rounds, 1'b0);
    test_random(rounds, 1'b1);

    $display(
        "statuses: %0d COMMIT, %0d ABORT, %0d REJ_CONN, %0d REJ_LENGTH; %0d grammar errors, %0d lone aborts; %0d stop races, %0d decisions at a stop, %0d resets",
        total_count[0], total_count[1], total_count[2], total_count[3], total_count[4],
        total_count[5], races, early_decides, resets);
    $display(
        "longest commit to its last buffer byte: %0d cycles; longest first-beat wait with room and a slot: %0d cycles",
        max_write_latency, max_ready_wait);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "msg_in unit test failed");
    $finish;
  end

endmodule
