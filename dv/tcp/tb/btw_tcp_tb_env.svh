typedef struct {
  int          code;
  int          conn;
  int          reason;
  int unsigned value;
  longint      cycle;
} btw_tcp_tb_event_t;

class btw_tcp_tb_env;
  virtual btw_tcp_tb_ctl_if  ctl;
  virtual btw_tcp_tb_axis_if msg_vif;
  virtual btw_tcp_tb_sts_if  sts_vif;
  virtual btw_tcp_tb_buf_if  sndbuf;
  btw_tcp_tb_rng             rng;
  btw_tcp_tb_app             app;
  btw_tcp_tb_consumer        consumer;
  btw_tcp_tb_mac_tx          tx;
  btw_tcp_tb_mac_rx          rx;
  btw_tcp_tb_host            host;

  int                        passed;
  int                        failed;
  int                        reported;
  bit                        monitors_on          = 1'b1;
  bit                        trace                = 1'b0;

  // connections as configured and as the model was told
  int unsigned               iss                  [8];
  int unsigned               venue_iss            [8];
  int                        venue_mss            [8];
  int                        venue_window         [8];
  bit                        tag_enable           [8];
  int                        takes                [8];
  bit                        tracked              [8];
  bit                        window_changed       [8];
  int unsigned               sent_end             [8];
  int                        rx_sent              [8];
  bit                        rx_exact             [8];
  int                        last_window          [8];
  int                        max_frame            = 1514;
  int                        tick                 = 32;
  int                        tick_after_reset     = 390;
  int                        rto_init             = 24;
  int                        rto_max              = 256;
  int                        retry_limit          = 6;
  int                        time_wait            = 8;

  // messages in port order, and what the ports showed
  btw_tcp_tb_msg             order                [$];
  btw_tcp_tb_msg             messages             [$];
  btw_tcp_tb_txframe_t       frames               [$];
  int                        outcomes             [5];
  int                        statuses;
  btw_tcp_tb_event_t         events               [$];
  bit                        poll_events          = 1'b1;
  int                        venue_failures;

  // figures
  string                     figure_name          [7] = '{
      "commit_to_frame",
      "hold_to_frame",
      "decision_to_last",
      "b2b_tx_idle",
      "b2b_rx_dropped",
      "fast_retransmit",
      "fast_retransmit_writes"
  };
  int                        figure_target        [7] = '{4, 4, 2, 1, 0, 96, 96};
  int                        figure_max           [7] = '{-1, -1, -1, -1, -1, -1, -1};
  int                        figure_count         [7];
  bit                        message_figures_done;

  function new(virtual btw_tcp_tb_ctl_if ctl, virtual btw_tcp_tb_axis_if msg_vif,
               virtual btw_tcp_tb_sts_if sts_vif, virtual btw_tcp_tb_axis_if mac_tx_vif,
               virtual btw_tcp_tb_axis_if mac_rx_vif, virtual btw_tcp_tb_axis_if m_rx_vif,
               virtual btw_tcp_tb_axil_if axil, virtual btw_tcp_tb_buf_if sndbuf,
               longint unsigned seed);
    btw_tcp_tb_rng app_rng = new(seed + 1);
    btw_tcp_tb_rng consumer_rng = new(seed + 2);
    btw_tcp_tb_rng tx_rng = new(seed + 3);
    btw_tcp_tb_rng host_rng = new(seed + 4);
    this.ctl = ctl;
    this.msg_vif = msg_vif;
    this.sts_vif = sts_vif;
    this.sndbuf = sndbuf;
    rng = new(seed);
    app = new(msg_vif, ctl, this, app_rng);
    consumer = new(m_rx_vif, ctl, this, consumer_rng);
    tx = new(mac_tx_vif, ctl, this, tx_rng);
    rx = new(mac_rx_vif, ctl, this);
    host = new(axil, ctl, this, host_rng);
    trace = $test$plusargs("trace");
    tcpm_reset();
    venue_reset();
  endfunction

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
      return;
    end
    failed++;
    if (reported++ < 50) $display("ERROR cycle %0d: %s", ctl.cycle, what);
  endfunction

  task start();
    host.drive_idle();
    fork
      app.run();
      consumer.run();
      tx.run();
      rx.run();
      monitor();
      event_poller();
    join_none
  endtask

  // every port sampled at each rising edge, model calls in port order
  task monitor();
    forever begin
      @(posedge ctl.clk);
      if (!monitors_on) continue;
      if (ctl.rst_n === 1'b1) begin
        tcpm_msg_cycle(int'(msg_vif.tvalid === 1'b1), int'(msg_vif.tvalid === 1'b1 &&
                       msg_vif.tready === 1'b1), msg_vif.tdata, int'(msg_vif.tkeep),
                       int'(msg_vif.tlast), int'(msg_vif.tuser), int'(msg_vif.tdest));
        if (sts_vif.valid === 1'b1) status();
      end
      consumer.sample();
      tx.sample();
      rx.sample();
    end
  endtask

  // messages and their statuses

  function void msg_started(btw_tcp_tb_msg msg);
    if (trace) $display("trace %0d: first beat conn %0d", ctl.cycle, msg.conn);
    order.push_back(msg);
    messages.push_back(msg);
  endfunction

  function void msg_last_beat(btw_tcp_tb_msg msg);
    if (trace)
      $display("trace %0d: last beat conn %0d length %0d ending %0d", ctl.cycle, msg.conn,
               msg.data.size(), msg.ending);
    msg.ready_always = tx.ready_percent >= 100 && tx.stall_left == 0;
    msg.wire_idle = !tx.in_frame;
    msg.window_open = !window_changed[msg.conn] && venue_window[msg.conn] >= 8192;
    msg.conn_takes = takes[msg.conn] == TcpmTakesYes;
    msg.sent_end = sent_end[msg.conn];
  endfunction

  function void status();
    btw_tcp_tb_msg msg;
    int failure;
    int conn = int'(sts_vif.conn);
    int outcome = int'(sts_vif.outcome);
    statuses++;
    failure = tcpm_sts_check(conn, outcome, sts_vif.seq, int'(sts_vif.length));
    check(failure == 0, $sformatf(
          "status conn %0d outcome %0d seq 0x%08x length %0d: %s",
          conn,
          outcome,
          sts_vif.seq,
          sts_vif.length,
          tcpm_error_text()
          ));
    if (outcome < 5) outcomes[outcome]++;
    if (order.size() == 0) begin
      check(0, "status with no message open");
      return;
    end
    msg = order.pop_front();
    check(msg.conn == conn, $sformatf("status for connection %0d, message sent to %0d", conn,
                                      msg.conn));
    if (trace)
      $display("trace %0d: status conn %0d outcome %0d seq 0x%08x length %0d", ctl.cycle, conn,
               outcome, sts_vif.seq, sts_vif.length);
    msg.status_seen = 1'b1;
    msg.outcome = outcome;
    msg.seq = sts_vif.seq;
    msg.length = int'(sts_vif.length);
  endfunction

  // frames from the engine

  function int conn_of_port(int port);
    int c = port - EnginePortBase;
    return (c >= 0 && c < 8) ? c : -1;
  endfunction

  function int conn_of_venue_frame(btw_tcp_tb_frame f);
    return conn_of_port(f.dst_port);
  endfunction

  function int expected_verdict(btw_tcp_tb_frame f);
    return f.verdict;
  endfunction

  function void tx_frame(btw_tcp_tb_frame f, longint start, longint beat_cycles[$],
                         longint last_presented, longint finish);
    btw_tcp_tb_txframe_t r;
    int failures;
    bit parsed = f.parse();
    r.start = start;
    r.last_presented = last_presented;
    r.finish = finish;
    r.error = f.mac_error;
    r.parsed = parsed;
    r.conn = parsed ? conn_of_port(f.src_port) : -1;
    r.seq = f.seq;
    r.length = parsed ? f.payload_length : 0;
    r.flags = f.flags;
    r.ack = f.ack;
    r.beats = beat_cycles.size();
    r.payload_end = finish;
    if (parsed) begin
      int index = (f.ip_offset + f.ip_total - 1) / 8;
      if (index < beat_cycles.size()) r.payload_end = beat_cycles[index];
    end
    frames.push_back(r);
    if (frames.size() > 200000) void'(frames.pop_front());
    if (trace)
      $display("trace %0d: frame conn %0d seq 0x%08x ack 0x%08x flags 0x%02x payload %0d bytes %0d error %0b from %0d last %0d",
               finish, r.conn, r.seq, r.ack, r.flags, r.length, f.data.size(), f.mac_error, start,
               last_presented);

    // only a stretched frame is held to MAX_FRAME, and one that reaches it ends there in error
    if (parsed && f.data.size() > natural_length(f)) begin
      int limit = (max_frame + 7) / 8 * 8;
      check(f.data.size() <= limit, $sformatf(
            "stretched frame of %0d bytes beyond MAX_FRAME %0d", f.data.size(), max_frame));
      // a commit accepted by the time the beat reaching MAX_FRAME is presented may still end it
      if (f.data.size() >= max_frame && !f.mac_error)
        check(app.last_decision >= start && app.last_decision <= last_presented, $sformatf(
              "stretched frame of %0d bytes reached MAX_FRAME %0d without the error flag (decision at %0d, last beat presented at %0d)",
              f.data.size(), max_frame, app.last_decision, last_presented));
    end
    if (!f.mac_error) begin
      check(f.data.size() >= 60, $sformatf("good frame of %0d bytes", f.data.size()));
      check(parsed && f.verdict == VerdictGood && r.conn >= 0, $sformatf(
            "good frame does not parse as IPv4 and TCP of a connection (verdict %0d)", f.verdict));
      if (parsed) begin
        for (int i = f.ip_offset + f.ip_total; i < f.data.size(); i++)
        if (f.data[i] != 0) begin
          check(0, "padding or stretch byte is not zero");
          break;
        end
      end
      if (parsed && r.conn >= 0 && f.payload_length > 0) begin
        for (int i = 0; i < f.payload_length; i++) begin
          int want = tcpm_committed(r.conn, f.seq + i);
          if (want != int'(f.data[f.payload_offset+i])) begin
            check(0, $sformatf(
                  "good frame of connection %0d byte at seq 0x%08x: 0x%02x, committed %0d",
                  r.conn,
                  f.seq + i,
                  f.data[f.payload_offset+i],
                  want
                  ));
            break;
          end
        end
        if (seq_lt(sent_end[r.conn], f.seq + f.payload_length))
          sent_end[r.conn] = f.seq + f.payload_length;
      end
    end
    foreach (f.data[i]) venue_tx_byte(int'(f.data[i]));
    failures = venue_tx_end(int'(f.mac_error), start);
    venue_failures += failures;
    check(failures == 0, $sformatf("venue check of a frame: %s", venue_error_text()));
  endfunction

  // the datagram padded to 60 bytes, where a stretch would begin
  function int natural_length(btw_tcp_tb_frame f);
    int length = f.ip_offset + f.ip_total;
    return length < 60 ? 60 : length;
  endfunction

  // frames to the engine

  function void rx_frame(btw_tcp_tb_frame f, longint finish);
    if (f.conn >= 0 && f.verdict == VerdictGood && f.flags[FlagAck])
      last_window[f.conn] = f.window;
  endfunction

  // reset, with an optional read and write presented in the first cycle after it

  task reset_dut(int cycles = 8, bit access = 1'b0);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    if (trace) $display("trace %0d: reset", ctl.cycle);
    tcpm_reset();
    venue_reset();
    app.on_reset();
    rx.on_reset();
    tx.on_reset();
    consumer.on_reset();
    order.delete();
    events.delete();
    foreach (takes[c]) begin
      takes[c] = TcpmTakesNo;
      tracked[c] = 1'b0;
      window_changed[c] = 1'b0;
      rx_sent[c] = 0;
    end
    max_frame = 1514;
    tick_after_reset = 390;
    repeat (cycles) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    if (access) first_cycle_access();
  endtask

  task first_cycle_access();
    int unsigned data;
    int read_resp;
    int write_resp;
    fork
      host.read_now(RegId, data, read_resp);
      host.write_now(RegTick, tick, write_resp, 0);
    join
    check(read_resp == 0 && data == IdValue, $sformatf(
          "ID read presented in the first cycle after reset: 0x%08x resp %0d", data, read_resp));
    check(write_resp == 0, "TICK write presented in the first cycle after reset");
    reg_expect(RegTick, tick);
    tick_after_reset = tick;
  endtask

  // host port

  task reg_write(int unsigned addr, int unsigned data, int expect_resp = 0);
    int resp;
    host.write(addr, data, resp);
    check(resp == expect_resp, $sformatf(
          "write 0x%03x = 0x%08x: bresp %0d, expected %0d", addr, data, resp, expect_resp));
  endtask

  task reg_read(int unsigned addr, output int unsigned data);
    int resp;
    host.read(addr, data, resp);
    check(resp == 0, $sformatf("read 0x%03x: rresp %0d", addr, resp));
  endtask

  task reg_expect(int unsigned addr, int unsigned want, int unsigned mask = 32'hFFFF_FFFF,
                  string what = "");
    int unsigned data;
    reg_read(addr, data);
    check((data & mask) == (want & mask), $sformatf(
          "read 0x%03x%s: 0x%08x, expected 0x%08x", addr, what, data & mask, want & mask));
  endtask

  function int unsigned conn_reg(int c, int offset);
    return RegConnBase + ConnStride * c + offset;
  endfunction

  task conn_read(int c, int offset, output int unsigned data);
    reg_read(conn_reg(c, offset), data);
  endtask

  task counter(int index, output int unsigned value);
    reg_read(RegCounterBase + 4 * index, value);
  endtask

  // global settings after a reset
  task setup();
    reg_expect(RegId, IdValue);
    reg_expect(RegTick, tick_after_reset, 32'hFFFF, " (TICK after reset)");
    reg_expect(RegMaxFrame, 1514, 32'h3FFF, " (MAX_FRAME after reset)");
    reg_write(RegTick, tick);
    reg_write(RegIrqEnable, 32'h1);
  endtask

  task set_max_frame(int bytes);
    reg_write(RegMaxFrame, bytes);
    max_frame = bytes;
  endtask

  // connections

  function longint unsigned engine_mac(int c);
    return 48'h02_00_00_00_10_00 | c;
  endfunction

  function longint unsigned venue_mac(int c);
    return 48'h02_00_00_00_20_00 | c;
  endfunction

  task configure(int c, int unsigned first = 32'hFFFF_FFFF, int mss = 1460,
                 int window = 65535, int ack_every = 1, int ack_delay = 16);
    longint unsigned local_mac = engine_mac(c);
    longint unsigned remote_mac = venue_mac(c);
    iss[c] = first == 32'hFFFF_FFFF ? btw_tcp_tb_uint_t'(rng.next64()) : first;
    venue_iss[c] = btw_tcp_tb_uint_t'(rng.next64());
    venue_mss[c] = mss;
    venue_window[c] = window;
    last_window[c] = window;
    tag_enable[c] = c % 2;
    window_changed[c] = 1'b0;
    reg_write(conn_reg(c, ConnLocalMacHi), local_mac[47:32]);
    reg_write(conn_reg(c, ConnLocalMacLo), local_mac[31:0]);
    reg_write(conn_reg(c, ConnRemoteMacHi), remote_mac[47:32]);
    reg_write(conn_reg(c, ConnRemoteMacLo), remote_mac[31:0]);
    reg_write(conn_reg(c, ConnTag), {15'h0, tag_enable[c], 16'(100 + c)});
    reg_write(conn_reg(c, ConnLocalIp), EngineIp);
    reg_write(conn_reg(c, ConnRemoteIp), VenueIpBase + c);
    reg_write(conn_reg(c, ConnPorts), {16'(EnginePortBase + c), 16'(VenuePortBase + c)});
    reg_write(conn_reg(c, ConnIss), iss[c]);
    reg_write(conn_reg(c, ConnWindow), {16'd1460, 16'd65535});
    reg_write(conn_reg(c, ConnRto), {16'(rto_max), 16'(rto_init)});
    reg_write(conn_reg(c, ConnRetry), {16'(time_wait), 8'h0, 8'(retry_limit)});
    reg_expect(conn_reg(c, ConnIss), iss[c]);
    venue_conn(c, remote_mac, local_mac, int'(tag_enable[c]), 100 + c, VenueIpBase + c, EngineIp,
               VenuePortBase + c, EnginePortBase + c, venue_iss[c], mss, window);
    venue_policy(c, ack_every, ack_delay, 0, 0, 0, 0, int'(rng.below(1 << 30)));
  endtask

  task command(int c, btw_tcp_cmd_e cmd, int expect_resp = 0);
    reg_write(RegCommand, {22'h0, cmd, 5'h0, 3'(c)}, expect_resp);
  endtask

  task open(int c);
    int resp;
    host.write(RegCommand, {22'h0, CmdOpen, 5'h0, 3'(c)}, resp);
    check(resp == 0, $sformatf("OPEN of connection %0d accepted (bresp %0d)", c, resp));
    if (resp != 0) return;
    tcpm_open(c, iss[c]);
    tracked[c] = 1'b1;
    sent_end[c] = iss[c] + 1;
  endtask

  task wait_state(int c, int state, int limit = 20000, output bit reached);
    int unsigned data;
    reached = 1'b0;
    for (int i = 0; i < limit / 8; i++) begin
      conn_read(c, ConnState, data);
      if (data[3:0] == state) begin
        reached = 1'b1;
        break;
      end
    end
  endtask

  function void set_takes(int c, int value);
    takes[c] = value;
    tcpm_takes(c, value, venue_mss[c]);
  endfunction

  task wait_established(int c, int limit = 40000);
    bit reached;
    wait_state(c, StEstablished, limit, reached);
    check(reached, $sformatf("connection %0d reaches ESTABLISHED", c));
    if (reached && takes[c] != TcpmTakesYes) set_takes(c, TcpmTakesYes);
  endtask

  task connect(int c, int unsigned first = 32'hFFFF_FFFF, int mss = 1460, int window = 65535,
               int ack_every = 1, int ack_delay = 16);
    configure(c, first, mss, window, ack_every, ack_delay);
    open(c);
    wait_established(c);
  endtask

  // from the write of CLOSE or ABORT until STATE no longer shows the connection taking
  // messages, a message that ends may be rejected or take its normal outcome
  task stop_taking(int c, btw_tcp_cmd_e cmd, int expect_resp = 0);
    int unsigned data;
    set_takes(c, TcpmTakesRace);
    command(c, cmd, expect_resp);
    for (int i = 0; i < 2000; i++) begin
      conn_read(c, ConnState, data);
      if (!data[StateTakes]) break;
    end
    check(!data[StateTakes], $sformatf("connection %0d stops taking messages", c));
    set_takes(c, TcpmTakesNo);
  endtask

  task close(int c);
    stop_taking(c, CmdClose);
  endtask

  task abort(int c);
    bit reached;
    stop_taking(c, CmdAbort);
    wait_state(c, StClosed, 4000, reached);
    check(reached, $sformatf("connection %0d CLOSED after ABORT", c));
  endtask

  // events

  task event_poller();
    int unsigned head;
    int unsigned value;
    int resp;
    forever begin
      int waited = 0;
      while (ctl.irq !== 1'b1 && waited < 256) begin
        @(posedge ctl.clk);
        waited++;
      end
      if (!poll_events || ctl.rst_n !== 1'b1) begin
        @(posedge ctl.clk);
        continue;
      end
      host.read(RegEvtHead, head, resp);
      if (resp != 0 || !head[31]) continue;
      host.read(RegEvtValue, value, resp);
      host.write(RegEvtPop, 0, resp);
      take_event('{code: int'(head[27:24]), conn: int'(head[18:16]), reason: int'(head[3:0]),
                   value: value, cycle: ctl.cycle});
    end
  endtask

  function void take_event(btw_tcp_tb_event_t e);
    int c = e.conn;
    events.push_back(e);
    case (e.code)
      EvtEstablished: begin
        check(e.value == venue_iss[c] + 1, $sformatf(
              "ESTABLISHED event of connection %0d carries RCV.NXT 0x%08x, expected 0x%08x",
              c,
              e.value,
              venue_iss[c] + 1
              ));
        if (takes[c] == TcpmTakesNo && tracked[c]) set_takes(c, TcpmTakesYes);
      end
      EvtClosed, EvtPeerFin, EvtSynRefused: ;
      default: check(0, $sformatf("event code %0d", e.code));
    endcase
  endfunction

  task wait_event(int code, int c, output btw_tcp_tb_event_t found, input int limit = 40000);
    found.code = -1;
    for (int i = 0; i < limit; i++) begin
      foreach (events[k]) begin
        if (events[k].code == code && events[k].conn == c) begin
          found = events[k];
          events.delete(k);
          return;
        end
      end
      @(posedge ctl.clk);
    end
    check(0, $sformatf("event %0d of connection %0d within %0d cycles", code, c, limit));
  endtask

  // a CLOSED event with its reason and the final NXT, and the model told
  task expect_closed(int c, int reason, int limit = 200000);
    btw_tcp_tb_event_t e;
    wait_event(EvtClosed, c, e, limit);
    if (e.code < 0) return;
    check(e.reason == reason, $sformatf(
          "CLOSED event of connection %0d reason %0d, expected %0d", c, e.reason, reason));
    repeat (8) @(posedge ctl.clk);
    check(e.value == tcpm_nxt(c), $sformatf(
          "CLOSED event of connection %0d final NXT 0x%08x, model 0x%08x", c, e.value,
          tcpm_nxt(c)));
    if (takes[c] != TcpmTakesNo) set_takes(c, TcpmTakesNo);
  endtask

  // the application and the venue

  function btw_tcp_tb_msg make_msg(int c, int length, int ending = EndCommit,
                                   bit decide_commit = 1'b1, int decide_delay = 0);
    btw_tcp_tb_msg msg = new();
    msg.conn = c;
    msg.ending = ending;
    msg.decide_commit = decide_commit;
    msg.decide_delay = decide_delay;
    if (ending == EndAbort) msg.abort_beats = (length + 7) / 8;
    else for (int i = 0; i < length; i++) msg.data.push_back(byte'(rng.below(256)));
    if (ending == EndAbort)
      for (int i = 0; i < 8 * msg.abort_beats; i++) msg.data.push_back(byte'(rng.below(256)));
    return msg;
  endfunction

  function void send_msg(int c, int length, int ending = EndCommit, bit decide_commit = 1'b1,
                         int decide_delay = 0);
    app.push(make_msg(c, length, ending, decide_commit, decide_delay));
  endfunction

  function void lone_abort();
    btw_tcp_tb_msg msg = new();
    msg.lone = 1'b1;
    msg.conn = rng.below(8);
    app.push(msg);
  endfunction

  function void venue_send(int c, int bytes);
    for (int i = 0; i < bytes; i++) begin
      int value = int'(rng.below(256));
      venue_app_send(c, value);
      tcpm_rx_expect(c, value);
    end
    rx_sent[c] += bytes;
  endfunction

  function void set_venue_window(int c, int window);
    venue_set_window(c, window);
    window_changed[c] = 1'b1;
  endfunction

  task wait_app(int limit = 400000);
    for (int i = 0; i < limit && !app.idle(); i++) @(posedge ctl.clk);
    check(app.idle(), "application queue drained");
  endtask

  // every message answered, every committed byte acknowledged and in the venue's stream
  task drain(int limit = 400000);
    int quiet = 0;
    bit done = 1'b0;
    wait_app(limit);
    for (int i = 0; i < limit && !done; i++) begin
      bit settled = tx.idle() && rx.idle() && order.size() == 0 && tcpm_sts_pending() == 0;
      foreach (tracked[c])
      if (tracked[c] && venue_stream_len(c) != int'(tcpm_nxt(c) - iss[c] - 1)) settled = 1'b0;
      foreach (tracked[c])
      if (tracked[c] && rx_exact[c] && tcpm_rx_delivered(c) != rx_sent[c]) settled = 1'b0;
      quiet = settled ? quiet + 1 : 0;
      done = quiet >= 200;
      @(posedge ctl.clk);
    end
    check(done, "traffic drained");
  endtask

  // the venue's stream, the model's committed stream and the send state registers
  task check_streams();
    int unsigned data;
    int unsigned una;
    int unsigned nxt;
    foreach (tracked[c]) begin
      int length;
      int mismatches = 0;
      if (!tracked[c]) continue;
      length = int'(tcpm_nxt(c) - iss[c] - 1);
      check(venue_stream_len(c) == length, $sformatf(
            "connection %0d: venue stream of %0d bytes, %0d committed", c, venue_stream_len(c),
            length));
      for (int i = 0; i < length && i < venue_stream_len(c); i++) begin
        int want = tcpm_committed(c, iss[c] + 1 + i);
        // bytes older than the model keeps were checked frame by frame when they were sent
        if (want == -2) continue;
        if (venue_stream_byte(c, i) != want) begin
          if (mismatches++ == 0)
            check(0, $sformatf(
                  "connection %0d stream byte %0d: venue 0x%02x, committed 0x%02x",
                  c,
                  i,
                  venue_stream_byte(
                      c, i
                  ),
                  want
                  ));
        end
      end
      if (mismatches == 0) check(1, "stream equal");
      if (rx_exact[c])
        check(tcpm_rx_delivered(c) == rx_sent[c], $sformatf(
              "connection %0d: %0d bytes delivered on m_rx, the venue sent %0d",
              c,
              tcpm_rx_delivered(
                  c
              ),
              rx_sent[c]
              ));
      conn_read(c, ConnState, data);
      if (data[3:0] == StEstablished || data[3:0] == StCloseWait) begin
        conn_read(c, ConnSndNxt, nxt);
        check(nxt == tcpm_nxt(c), $sformatf("connection %0d SND_NXT 0x%08x, model 0x%08x", c,
                                            nxt, tcpm_nxt(c)));
        for (int i = 0; i < 200; i++) begin
          conn_read(c, ConnSndUna, una);
          if (una == nxt) break;
          repeat (50) @(posedge ctl.clk);
        end
        check(una == nxt, $sformatf("connection %0d SND_UNA 0x%08x reaches SND_NXT 0x%08x", c,
                                    una, nxt));
        conn_read(c, ConnSndMax, data);
        check(data == nxt, $sformatf("connection %0d SND_MAX 0x%08x", c, data));
        conn_read(c, ConnSndSch, data);
        check(data == nxt, $sformatf("connection %0d SND_SCH 0x%08x", c, data));
        conn_read(c, ConnSndSpec, data);
        check(data == nxt, $sformatf("connection %0d SND_SPEC 0x%08x", c, data));
      end
    end
  endtask

  // counters against the model and the testbench's own counts since the last reset
  task check_counters(bit exact_tx = 1'b1);
    int unsigned value;
    int unsigned drops;
    for (int i = CntMsgCommit; i <= CntMsgLoneAbort; i++) begin
      counter(i, value);
      check(value == tcpm_count(i), $sformatf("counter %0d: %0d, model %0d", i, value,
                                              tcpm_count(i)));
    end
    if (exact_tx) begin
      counter(CntTxFrames, value);
      check(value == tx.good_frames, $sformatf("TX_FRAMES %0d, %0d good frames seen", value,
                                               tx.good_frames));
      counter(CntTxErrorFrames, value);
      check(value == tx.error_frames, $sformatf("TX_ERROR_FRAMES %0d, %0d seen", value,
                                                tx.error_frames));
    end
    counter(CntRxDropMac, value);
    check(value == rx.verdicts[VerdictMac], $sformatf("RX_DROP_MAC %0d, expected %0d", value,
                                                      rx.verdicts[VerdictMac]));
    counter(CntRxDropIp, value);
    check(value == rx.verdicts[VerdictIp], $sformatf("RX_DROP_IP %0d, expected %0d", value,
                                                     rx.verdicts[VerdictIp]));
    counter(CntRxDropTcp, value);
    check(value == rx.verdicts[VerdictTcp], $sformatf("RX_DROP_TCP %0d, expected %0d", value,
                                                      rx.verdicts[VerdictTcp]));
    counter(CntRxFrames, value);
    counter(CntRxDropMatch, drops);
    check(value + drops == rx.verdicts[VerdictGood], $sformatf(
          "RX_FRAMES %0d and RX_DROP_MATCH %0d, %0d frames with a good verdict", value, drops,
          rx.verdicts[VerdictGood]));
    reg_expect(RegStatus, 0, 32'h1, " (event queue overflow)");
  endtask

  task final_checks(bit exact_tx = 1'b1);
    check(tcpm_sts_pending() == 0, $sformatf("%0d statuses never seen", tcpm_sts_pending()));
    check(order.size() == 0, $sformatf("%0d messages without a status", order.size()));
    check(venue_errors() == 0, $sformatf("venue errors: %0d (%s)", venue_errors(),
                                         venue_error_text()));
    check_streams();
    check_counters(exact_tx);
  endtask

  // figures

  function void figure(int index, int value, string what);
    figure_count[index]++;
    if (value > figure_max[index]) figure_max[index] = value;
    check(value <= figure_target[index], $sformatf(
          "figure %s: %0d, target %0d (%s)", figure_name[index], value, figure_target[index],
          what));
  endfunction

  function int first_frame_after(longint cycle);
    int low = 0;
    int high = frames.size();
    while (low < high) begin
      int mid = (low + high) / 2;
      if (frames[mid].start > cycle) high = mid;
      else low = mid + 1;
    end
    return low < frames.size() ? low : -1;
  endfunction

  function void message_figures();
    if (message_figures_done) return;
    message_figures_done = 1'b1;
    foreach (messages[i]) begin
      btw_tcp_tb_msg m = messages[i];
      int f;
      bit clear;
      if (!m.status_seen || m.grammar != GrammarNone || m.ending == EndAbort) continue;
      f = first_frame_after(m.last_cycle);
      if (f < 0) continue;
      // a message that races a close is not granted the fast path, so it has no figure
      clear = m.ready_always && m.wire_idle && m.window_open && m.conn_takes &&
          m.sent_end == m.seq &&
          frames[f].conn == m.conn && frames[f].seq == m.seq && frames[f].length == m.length;
      if (clear && m.ending == EndCommit && m.outcome == MsgCommit)
        figure(0, int'(frames[f].start - m.last_cycle), $sformatf(
               "message of connection %0d at 0x%08x", m.conn, m.seq));
      if (clear && m.ending == EndHold)
        figure(1, int'(frames[f].start - m.last_cycle), $sformatf(
               "message of connection %0d at 0x%08x", m.conn, m.seq));
      if (m.ending == EndHold && m.decision_cycle >= 0 && m.ready_always) begin
        for (int k = f; k < frames.size() && frames[k].start <= m.decision_cycle; k++) begin
          if (frames[k].conn != m.conn || frames[k].seq != m.seq ||
              frames[k].length != m.length)
            continue;
          if (frames[k].payload_end <= m.decision_cycle &&
              frames[k].last_presented >= m.decision_cycle)
            figure(2, int'(frames[k].last_presented - m.decision_cycle), $sformatf(
                   "stretching frame of connection %0d at 0x%08x", m.conn, m.seq));
          break;
        end
      end
    end
  endfunction

  function void require_figure(int index);
    check(figure_count[index] > 0, $sformatf("figure %s measured", figure_name[index]));
  endfunction

  function void report(string test);
    message_figures();
    foreach (figure_name[i]) begin
      if (figure_count[i] == 0) continue;
      $display("figure %s max %0d", figure_name[i], figure_max[i]);
      $display("  %0d events, target %0d", figure_count[i], figure_target[i]);
    end
    $display("%s: %0d messages (%0d commit, %0d abort, %0d rejected), %0d frames sent", test,
             statuses, outcomes[0], outcomes[1], outcomes[2] + outcomes[3] + outcomes[4],
             frames.size());
  endfunction
endclass
