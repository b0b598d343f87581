class btw_tcp_tb_tests;
  btw_tcp_tb_env env;
  btw_tcp_tb_rng rng;

  function new(btw_tcp_tb_env env);
    this.env = env;
    this.rng = env.rng;
  endfunction

  // random messages over the given connections
  task traffic(int conns[$], int count, int hold_percent = 30, int abort_percent = 10,
               int min_length = 1, int max_length = 256, int max_delay = 20, int gap_percent = 0,
               int grammar_percent = 0, int lone_percent = 0, bit wait_ready = 1'b0);
    for (int i = 0; i < count; i++) begin
      btw_tcp_tb_msg msg;
      int c = conns[rng.below(conns.size())];
      int kind = rng.below(100);
      int ending = kind < hold_percent ? EndHold :
          kind < hold_percent + abort_percent ? EndAbort : EndCommit;
      if (lone_percent > 0 && rng.chance(lone_percent)) env.lone_abort();
      msg = env.make_msg(c, rng.range(min_length, max_length), ending, rng.chance(70),
                         rng.range(0, max_delay));
      msg.gap_percent = gap_percent;
      msg.wait_ready = wait_ready;
      if (grammar_percent > 0 && rng.chance(grammar_percent)) begin
        msg.grammar = ending == EndHold ? rng.range(1, 3) : rng.range(1, 2);
        if (msg.grammar == GrammarShortBeat && msg.data.size() <= 16) msg.grammar = GrammarLastKeep;
        if (ending == EndAbort) msg.grammar = GrammarNone;
      end
      env.app.push(msg);
    end
  endtask

  // venue data to the engine in chunks, while messages run
  task venue_traffic(int conns[$], int chunks, int chunk_bytes, int spacing);
    for (int i = 0; i < chunks; i++) begin
      foreach (conns[k]) env.venue_send(conns[k], rng.range(1, chunk_bytes));
      repeat (spacing) @(posedge env.ctl.clk);
    end
  endtask

  // host reads of counters and connection state during traffic
  task host_traffic(int accesses);
    int unsigned data;
    for (int i = 0; i < accesses; i++) begin
      if (rng.chance(50)) env.counter(rng.below(NumCounters), data);
      else env.conn_read(rng.below(8), ConnState + 4 * rng.below(9), data);
    end
  endtask

  // frames other than the resend with a beat on mac_tx after the third duplicate ACK's tlast
  // and before the resend's first beat, and the cycles they held the wire
  function void frames_between(longint third, longint resend, output int ahead, output int busy);
    int f = env.first_frame_after(third - 20000);
    ahead = 0;
    busy = 0;
    if (f < 0) return;
    for (int i = f; i < env.frames.size() && env.frames[i].start < resend; i++) begin
      if (env.frames[i].finish <= third) continue;
      ahead++;
      busy += int'((env.frames[i].finish < resend ? env.frames[i].finish : resend - 1) -
                   (env.frames[i].start > third ? env.frames[i].start : third + 1) + 1);
    end
  endfunction

  // only fast retransmits with the wire free between the third duplicate ACK and the resend
  // count toward the figure
  function void fast_retransmit_figure(int conns[$]);
    foreach (conns[k]) begin
      int c = conns[k];
      int behind = 0;
      int behind_max = -1;
      int frames_max = 0;
      for (int i = 0; i < venue_stat(c, VenueStatFastrxCount); i++) begin
        longint third = venue_fastrx_event(c, i, 0);
        longint resend = venue_fastrx_event(c, i, 1);
        int ahead;
        int busy;
        frames_between(third, resend, ahead, busy);
        if (ahead == 0) begin
          env.figure(5, int'(resend - third), $sformatf(
                     "connection %0d, third duplicate ACK at %0d", c, third));
          continue;
        end
        behind++;
        if (resend - third > behind_max) behind_max = int'(resend - third);
        if (ahead > frames_max) frames_max = ahead;
        if (env.trace)
          $display("trace %0d: fast retransmit of connection %0d after %0d cycles, %0d frames on the wire for %0d cycles",
                   resend, c, resend - third, ahead, busy);
      end
      if (behind > 0)
        $display("fast retransmits behind other frames, connection %0d: %0d, longest %0d cycles, up to %0d frames ahead (not a figure)",
                 c, behind, behind_max, frames_max);
    end
  endfunction

  // engine closes first, the venue then closes its side
  task close_both(int c);
    env.close(c);
    for (int i = 0; i < 20000 && !venue_fin_seen(c); i++) @(posedge env.ctl.clk);
    env.check(venue_fin_seen(c) != 0, $sformatf("venue saw the FIN of connection %0d", c));
    env.check(venue_fin_seq(c) == tcpm_nxt(c), $sformatf(
              "FIN of connection %0d at 0x%08x, final NXT 0x%08x", c, venue_fin_seq(c),
              tcpm_nxt(c)));
    venue_fin(c);
    env.expect_closed(c, CloseNormal);
  endtask

  // smoke: one connection, a few committed messages acknowledged, close

  task test_smoke();
    env.setup();
    env.connect(0);
    for (int i = 0; i < 4; i++) env.send_msg(0, rng.range(16, 100));
    env.drain();
    env.check(env.outcomes[MsgCommit] == 4, $sformatf("4 messages committed (%0d)",
                                                      env.outcomes[MsgCommit]));
    env.check_streams();
    close_both(0);
    env.final_checks();
  endtask

  // speculative sends, decisions at random delays, some past MAX_FRAME

  task test_spec();
    int conns[$] = '{0, 1, 2, 3};
    env.setup();
    env.set_max_frame(256);
    foreach (conns[k]) env.connect(conns[k]);
    traffic(conns, 300, 70, 0, 1, 200, 80);
    env.drain();
    env.final_checks();
  endtask

  // every ending of the grammar, lone abort beats, grammar errors, lengths past 512

  task test_endings();
    int conns[$] = '{0, 1, 2};
    env.setup();
    env.connect(0);
    env.connect(1, 32'hFFFF_FF00, 1460);
    traffic(conns, 300, 30, 20, 1, 530, 10, 20, 5, 10);
    env.drain();
    grammar_after_hold(0);
    env.final_checks();
  endtask

  // a held message followed by beats without tlast: REJ_GRAMMAR, discarded through tlast
  task grammar_after_hold(int c);
    btw_tcp_tb_msg held[$];
    btw_tcp_tb_msg next[$];
    for (int i = 0; i < 3; i++) begin
      btw_tcp_tb_msg msg = env.make_msg(c, rng.range(1, 200), EndHold);
      msg.grammar = GrammarAfterHold;
      held.push_back(msg);
      env.app.push(msg);
      msg = env.make_msg(c, rng.range(1, 200));
      next.push_back(msg);
      env.app.push(msg);
    end
    env.drain();
    foreach (held[i]) begin
      env.check(held[i].outcome == MsgRejGrammar, $sformatf(
                "held message %0d with beats after it: outcome %0d, expected REJ_GRAMMAR", i,
                held[i].outcome));
      env.check(next[i].outcome == MsgCommit, $sformatf(
                "message after the discarded beats %0d: outcome %0d, expected COMMIT", i,
                next[i].outcome));
    end
  endtask

  // loss, duplication, reordering and corruption both ways

  task test_faults();
    int conns[$] = '{0, 1, 2, 3};
    env.setup();
    foreach (conns[k]) begin
      env.connect(conns[k]);
      venue_policy(conns[k], rng.range(1, 3), rng.range(0, 64), 20, 20, 20, 20, k + 7);
      env.rx_exact[conns[k]] = 1'b1;
    end
    fork
      traffic(conns, 300, 20, 10, 1, 300, 20, 10);
      venue_traffic(conns, 40, 200, 100);
    join
    env.drain(1000000);
    fast_retransmit_figure(conns);

    // after the faults, a loss of its own on each connection with the wire free
    foreach (conns[k]) begin
      venue_policy(conns[k], 1, 0, 0, 0, 0, 0, k + 7);
      lose_one(conns[k], -1, 5);
      env.drain();
    end
    env.require_figure(5);
    env.final_checks();
  endtask

  // eight connections at full rate with venue data, m_rx at 50% and host accesses

  task test_full_rate();
    int conns[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    env.setup();
    foreach (conns[k]) begin
      env.connect(conns[k], 32'hFFFF_FFFF, 1460, 65535, 1, 0);
      venue_policy(conns[k], 1, 0, 3, 0, 0, 0, k + 11);
      env.rx_exact[conns[k]] = 1'b1;
    end
    env.consumer.ready_percent = 50;
    fork
      traffic(conns, 800, 10, 5, 32, 256, 4, 0, 0, 0, 1'b1);
      venue_traffic(conns, 20, 400, 200);
      host_traffic(300);
    join
    env.drain(1000000);
    fast_retransmit_figure(conns);
    env.final_checks();
  endtask

  // open, both closes, RST both ways, the retry limit, ABORT in mid-frame, reopen, reset

  task test_lifecycle();
    btw_tcp_tb_event_t e;
    int unsigned data;
    bit reached;
    env.setup();

    // engine closes first
    env.connect(0);
    for (int i = 0; i < 5; i++) env.send_msg(0, rng.range(1, 200));
    env.drain();
    close_both(0);

    // venue closes first
    env.connect(1);
    for (int i = 0; i < 5; i++) env.send_msg(1, rng.range(1, 200));
    env.drain();
    venue_fin(1);
    env.wait_event(EvtPeerFin, 1, e);
    env.wait_state(1, StCloseWait, 4000, reached);
    env.check(reached, "CLOSE-WAIT after the venue's FIN");
    env.send_msg(1, 40);
    env.drain();
    env.close(1);
    env.expect_closed(1, CloseNormal);
    env.check(venue_fin_seq(1) == tcpm_nxt(1), "FIN after the last committed byte");

    // RST from the venue
    env.connect(2);
    for (int i = 0; i < 3; i++) env.send_msg(2, 64);
    env.drain();
    env.set_takes(2, TcpmTakesRace);
    venue_rst(2);
    env.expect_closed(2, CloseRstIn);

    // RST to the venue
    env.connect(3);
    env.send_msg(3, 100);
    env.drain();
    env.abort(3);
    env.expect_closed(3, CloseHostAbort);
    for (int i = 0; i < 2000 && venue_state(3) != VenueListen; i++) @(posedge env.ctl.clk);
    env.check(venue_state(3) == VenueListen, "venue back in LISTEN after the RST");

    // the retry limit
    env.connect(4);
    env.send_msg(4, 100);
    env.drain();
    env.set_takes(4, TcpmTakesRace);
    venue_mute(4, 1);
    env.send_msg(4, 100);
    env.wait_app();
    env.expect_closed(4, CloseRetryLimit, 400000);
    env.tracked[4] = 1'b0;

    // ABORT while a held message's frame stretches
    env.connect(5);
    env.app.push(env.make_msg(5, 64, EndHold, 1'b1, 300));
    for (int i = 0; i < 400 && !env.tx.in_frame; i++) @(posedge env.ctl.clk);
    repeat (20) @(posedge env.ctl.clk);
    env.abort(5);
    env.expect_closed(5, CloseHostAbort);
    env.wait_app();

    // a refused SYN-ACK, then ABORT in SYN-SENT
    env.configure(6);
    venue_refuse(6, 0, 1);
    env.open(6);
    env.wait_event(EvtSynRefused, 6, e);
    env.conn_read(6, ConnState, data);
    env.check(data[3:0] == StSynSent, "SYN-SENT after a refused SYN-ACK");
    env.abort(6);
    env.expect_closed(6, CloseHostAbort);
    env.tracked[6] = 1'b0;

    config_locked(2);
    syn_timeout(5);
    event_overflow(3);

    // reopen
    env.connect(0);
    for (int i = 0; i < 5; i++) env.send_msg(0, rng.range(1, 300));
    env.drain();
    env.final_checks();

    // a reset alone in mid-traffic, an access in the first cycle after it, reopen
    env.connect(7);
    traffic('{0, 7}, 40, 20, 10);
    repeat (300) @(posedge env.ctl.clk);
    env.reset_dut(8, 1'b1);
    env.setup();
    env.connect(0);
    env.connect(7);
    traffic('{0, 7}, 40, 20, 10);
    env.drain();
    env.final_checks();
  endtask

  // configuration writes and commands refused outside their states
  task config_locked(int c);
    int offsets[$] = '{ConnLocalMacHi, ConnLocalMacLo, ConnRemoteMacHi, ConnRemoteMacLo, ConnTag,
                       ConnLocalIp, ConnRemoteIp, ConnPorts, ConnIss, ConnWindow, ConnRto,
                       ConnRetry};
    int unsigned original[$];
    int unsigned data;
    env.connect(c);
    foreach (offsets[k]) begin
      env.conn_read(c, offsets[k], data);
      original.push_back(data);
    end
    foreach (offsets[k]) env.reg_write(env.conn_reg(c, offsets[k]), ~original[k], 2);
    foreach (offsets[k])
      env.reg_expect(env.conn_reg(c, offsets[k]), original[k], 32'hFFFF_FFFF, $sformatf(
                     " (connection %0d register 0x%02x after a refused write)", c, offsets[k]));
    env.command(c, CmdOpen, 2);
    env.conn_read(c, ConnState, data);
    env.check(data[3:0] == StEstablished && data[StateTakes], $sformatf(
              "connection %0d still ESTABLISHED and taking messages after a refused OPEN (0x%03x)",
              c, data));
    env.send_msg(c, 50);
    env.drain();
    close_both(c);
    env.command(c, CmdClose, 2);
    env.command(c, CmdAbort, 2);
    env.conn_read(c, ConnState, data);
    env.check(data[3:0] == StClosed, $sformatf("connection %0d CLOSED after refused commands", c));
  endtask

  // a silent venue: the SYN is resent with backoff, then RST alone and RETRY_LIMIT
  task syn_timeout(int c);
    int saved[3] = '{env.rto_init, env.rto_max, env.retry_limit};
    int timeouts[$];
    int first = env.frames.size();
    int rto;
    longint previous;
    int syns = 0;
    int resets = 0;
    int k = 0;
    env.rto_init = 4;
    env.rto_max = 12;
    env.retry_limit = 3;
    env.configure(c);
    env.rto_init = saved[0];
    env.rto_max = saved[1];
    env.retry_limit = saved[2];
    venue_mute(c, 1);
    env.open(c);
    repeat (20) @(posedge env.ctl.clk);
    env.command(c, CmdClose, 2);
    env.reg_write(env.conn_reg(c, ConnIss), env.iss[c] + 1000, 2);
    env.reg_expect(env.conn_reg(c, ConnIss), env.iss[c], 32'hFFFF_FFFF, " (ISS in SYN-SENT)");
    env.expect_closed(c, CloseRetryLimit, 100000);
    env.tracked[c] = 1'b0;
    venue_mute(c, 0);

    // RTO of 4 ticks doubling to a cap of 12 with 3 retries, then the RST
    rto = 4;
    for (int i = 0; i < 4; i++) begin
      timeouts.push_back(rto);
      rto = rto * 2 > 12 ? 12 : rto * 2;
    end
    for (int i = first; i < env.frames.size(); i++) begin
      btw_tcp_tb_txframe_t f = env.frames[i];
      if (f.conn != c) continue;
      if (f.flags == (1 << FlagSyn)) begin
        env.check(!f.error && f.seq == env.iss[c] && f.ack == 0, $sformatf(
                  "SYN of connection %0d: seq 0x%08x ack 0x%08x error %0b", c, f.seq, f.ack,
                  f.error));
        syns++;
      end else if (f.flags == (1 << FlagRst)) begin
        env.check(!f.error && f.seq == env.iss[c] + 1 && f.ack == 0, $sformatf(
                  "RST of connection %0d in SYN-SENT: seq 0x%08x ack 0x%08x, expected 0x%08x and 0",
                  c, f.seq, f.ack, env.iss[c] + 1));
        resets++;
      end else begin
        env.check(0, $sformatf("frame with flags 0x%02x from connection %0d in SYN-SENT", f.flags,
                               c));
        continue;
      end
      if (syns + resets > 1 && k < timeouts.size()) begin
        int low = timeouts[k] * env.tick - 40;
        int high = (timeouts[k] + 1) * env.tick + 40;
        int gap = int'(f.start - previous);
        env.check(gap >= low && gap <= high, $sformatf(
                  "connection %0d frame %0d in SYN-SENT %0d cycles after the previous, expected %0d to %0d",
                  c, syns + resets, gap, low, high));
        k++;
      end
      previous = f.start;
    end
    env.check(syns == 4, $sformatf("connection %0d: %0d SYNs, expected the first and 3 retries",
                                   c, syns));
    env.check(resets == 1, $sformatf("connection %0d: %0d RSTs at the retry limit", c, resets));
  endtask

  // 17 events with nobody reading the queue: the last is lost and flagged
  task event_overflow(int c);
    int unsigned head;
    int unsigned value;
    env.poll_events = 1'b0;
    repeat (600) @(posedge env.ctl.clk);
    env.reg_expect(RegEvtHead, 0, 32'h8000_0000, " (event queue empty)");
    venue_mute(c, 1);
    for (int i = 0; i <= EvqDepth; i++) begin
      env.open(c);
      env.abort(c);
      if (i == EvqDepth - 1) begin
        env.reg_expect(RegStatus, 0, 32'h1, " (16 events queued)");
        repeat (3) @(posedge env.ctl.clk);
        env.check(env.ctl.irq === 1'b1, "irq with events queued and enabled");
      end
    end
    env.tracked[c] = 1'b0;
    venue_mute(c, 0);

    env.reg_expect(RegStatus, 1, 32'h1, " (overflow after 17 events)");
    env.reg_write(RegStatus, 0);
    env.reg_expect(RegStatus, 1, 32'h1, " (overflow after writing 0)");
    env.reg_write(RegIrqEnable, 32'h2);
    repeat (3) @(posedge env.ctl.clk);
    env.check(env.ctl.irq === 1'b1, "irq with the overflow enabled");
    env.reg_write(RegIrqEnable, 32'h0);
    repeat (3) @(posedge env.ctl.clk);
    env.check(env.ctl.irq === 1'b0, "irq low with nothing enabled");
    env.reg_write(RegIrqEnable, 32'h2);
    env.reg_write(RegStatus, 1);
    env.reg_expect(RegStatus, 0, 32'h1, " (overflow cleared)");
    repeat (3) @(posedge env.ctl.clk);
    env.check(env.ctl.irq === 1'b0, "irq low once the overflow is cleared");

    // 16 CLOSED events in order, the 17th lost
    for (int i = 0; i < EvqDepth; i++) begin
      env.reg_read(RegEvtHead, head);
      env.reg_read(RegEvtValue, value);
      env.check(head[31] && head[27:24] == EvtClosed && head[18:16] == 3'(c) &&
                head[3:0] == CloseHostAbort && value == env.iss[c] + 1, $sformatf(
                "event %0d: head 0x%08x value 0x%08x, expected CLOSED of %0d by ABORT at 0x%08x",
                i, head, value, c, env.iss[c] + 1));
      env.reg_write(RegEvtPop, 0);
    end
    env.reg_expect(RegEvtHead, 0, 32'h8000_0000, " (the 17th event lost)");
    env.reg_write(RegEvtPop, 0);
    env.reg_write(RegIrqEnable, 32'h1);
    repeat (3) @(posedge env.ctl.clk);
    env.check(env.ctl.irq === 1'b0, "irq low with the queue empty");
    env.poll_events = 1'b1;
  endtask

  // bit flips in send buffer words about to be resent

  function int buffer_word(int c, int unsigned seq);
    return c * BufConnWords + int'(seq[12:4]);
  endfunction

  task resend_after_flips(int c, int flips, output bit flipped);
    int unsigned una = env.iss[c] + 1;
    int word;
    int lane;
    flipped = 1'b0;
    if (!env.sndbuf.reachable()) begin
      env.check(0, "send buffer RAM reachable by name");
      return;
    end
    venue_mute(c, 1);
    for (int i = 0; i < 4; i++) env.send_msg(c, 64);
    env.wait_app();
    for (int i = 0; i < 4000 && env.sent_end[c] != tcpm_nxt(c); i++) @(posedge env.ctl.clk);
    env.check(env.sent_end[c] == tcpm_nxt(c), "messages sent before the flips");
    @(negedge env.ctl.clk);
    word = buffer_word(c, una + 8);
    lane = int'((una + 8) & 15);
    env.sndbuf.flip(word, 8 * lane + rng.below(8));
    if (flips > 1) env.sndbuf.flip(word, 8 * ((lane + 1) % 16) + rng.below(8));
    flipped = 1'b1;
  endtask

  task test_bitflip();
    int unsigned value;
    bit flipped;
    env.setup();

    // a single flip is corrected in the resent frame
    env.connect(0);
    resend_after_flips(0, 1, flipped);
    if (!flipped) return;
    for (int i = 0; i < 20000 && venue_stat(0, VenueStatRetransFrames) == 0; i++)
      @(posedge env.ctl.clk);
    env.check(venue_stat(0, VenueStatRetransFrames) > 0, "retransmission after the flip");
    venue_mute(0, 0);
    env.drain();
    env.counter(CntBufCorr, value);
    env.check(value >= 1, $sformatf("BUF_CORR %0d after a single flip", value));
    env.counter(CntBufUncorr, value);
    env.check(value == 0, $sformatf("BUF_UNCORR %0d after a single flip", value));

    // a double flip resets the connection
    env.connect(1);
    resend_after_flips(1, 2, flipped);
    env.set_takes(1, TcpmTakesRace);
    env.expect_closed(1, CloseBufError, 100000);
    env.tracked[1] = 1'b0;
    env.counter(CntBufUncorr, value);
    env.check(value == 1, $sformatf("BUF_UNCORR %0d after a double flip", value));
    deferred_double_flip(2);
    env.final_checks();
  endtask

  // a double flip in deferred data, met by the resend that would first send it
  task deferred_double_flip(int c);
    btw_tcp_tb_frame ack = new();
    byte unsigned none[$];
    int unsigned sch;
    int unsigned value;
    int first;
    int word;
    int lane;
    env.connect(c);
    env.send_msg(c, 64);
    env.drain();
    env.set_venue_window(c, 0);
    ack.build(env.venue_mac(c), env.engine_mac(c), env.tag_enable[c], 100 + c, VenueIpBase + c,
              EngineIp, VenuePortBase + c, EnginePortBase + c, env.venue_iss[c] + 1,
              env.sent_end[c], 8'h10, 0, none);
    ack.conn = c;
    env.rx.push(ack);
    repeat (200) @(posedge env.ctl.clk);
    env.conn_read(c, ConnSndSch, sch);
    env.check(sch == tcpm_nxt(c), $sformatf("SND_SCH 0x%08x before the deferred data", sch));
    env.set_takes(c, TcpmTakesRace);
    for (int i = 0; i < 3; i++) env.send_msg(c, 100);
    env.wait_app();
    repeat (4) @(posedge env.ctl.clk);
    @(negedge env.ctl.clk);
    first = env.frames.size();
    word = buffer_word(c, sch);
    lane = int'(sch & 15);
    env.sndbuf.flip(word, 8 * lane + rng.below(8));
    env.sndbuf.flip(word, 8 * ((lane + 1) % 16) + rng.below(8));
    env.set_venue_window(c, 65535);
    env.expect_closed(c, CloseBufError, 100000);
    env.tracked[c] = 1'b0;
    env.counter(CntBufUncorr, value);
    env.check(value == 2, $sformatf("BUF_UNCORR %0d after a flip in deferred data", value));
    for (int i = first; i < env.frames.size(); i++)
      env.check(env.frames[i].conn != c || env.frames[i].error || env.frames[i].length == 0 ||
                seq_lt(env.frames[i].seq + env.frames[i].length - 1, sch), $sformatf(
                "good frame of connection %0d at 0x%08x with %0d bytes of the broken deferred data",
                c, env.frames[i].seq, env.frames[i].length));
    env.check(venue_stream_len(c) == int'(sch - env.iss[c] - 1), $sformatf(
              "venue stream of connection %0d: %0d bytes, deferred data began at byte %0d", c,
              venue_stream_len(c), sch - env.iss[c] - 1));
  endtask

  // a reset in mid-traffic on four connections, then traffic again

  task test_reset_mid();
    int conns[$] = '{0, 1, 2, 3};
    env.setup();
    foreach (conns[k]) env.connect(conns[k]);
    env.consumer.ready_percent = 60;
    env.app.continue_after_reset = 1'b1;
    traffic(conns, 200, 30, 10, 1, 300, 20, 20);
    // the venue's chunks stop at the reset; the outer fork keeps the disable away from the
    // environment's own processes
    fork
      begin
        fork
          venue_traffic(conns, 10, 300, 50);
        join_none
        repeat (rng.range(300, 900)) @(posedge env.ctl.clk);
        disable fork;
        env.reset_dut(rng.range(1, 6), 1'b1);
      end
    join
    env.app.continue_after_reset = 1'b0;
    env.wait_app();
    env.setup();
    foreach (conns[k]) begin
      env.connect(conns[k]);
      env.rx_exact[conns[k]] = 1'b1;
    end
    fork
      traffic(conns, 100, 30, 10);
      venue_traffic(conns, 5, 300, 100);
    join
    env.drain();
    env.final_checks();
  endtask

  // back-to-back 64-byte messages on one connection: each sent once, at most one idle cycle

  task test_b2b_tx();
    int unsigned value;
    int data_frames = 0;
    int previous = -1;
    env.setup();
    env.connect(0, 32'hFFFF_FFFF, 1460, 65535, 1, 0);
    repeat (100) @(posedge env.ctl.clk);
    for (int i = 0; i < 64; i++) env.send_msg(0, 64);
    env.drain();
    foreach (env.frames[k]) begin
      if (env.frames[k].conn != 0 || env.frames[k].length == 0 || env.frames[k].error) continue;
      data_frames++;
      if (previous >= 0 && data_frames > 2)
        env.figure(3, int'(env.frames[k].start - env.frames[previous].finish - 1), $sformatf(
                   "frame at 0x%08x", env.frames[k].seq));
      previous = k;
    end
    env.check(data_frames == 64, $sformatf("64 data frames, %0d sent", data_frames));
    env.check(venue_stat(0, VenueStatRetransFrames) == 0, "no byte sent twice");
    env.counter(CntTxRetrans, value);
    env.check(value == 0, $sformatf("TX_RETRANS %0d", value));
    env.require_figure(3);
    env.final_checks();
  endtask

  // back-to-back 64-byte received frames with m_rx ready: none dropped

  task test_b2b_rx();
    int unsigned value;
    int unsigned drops = 0;
    env.setup();
    env.connect(0, 32'hFFFF_FFFF, 1460, 65535, 1, 0);
    env.rx_exact[0] = 1'b1;
    venue_segment(0, 10);
    env.venue_send(0, 4000);
    env.drain();
    env.check(venue_stat(0, VenueStatFramesOut) >= 400, $sformatf(
              "%0d frames given to the engine", venue_stat(0, VenueStatFramesOut)));
    for (int i = CntRxDropMac; i <= CntRxDropSeq; i++) begin
      env.counter(i, value);
      drops += value;
    end
    env.figure(4, int'(drops), "drops of back-to-back 64-byte frames");
    env.final_checks();
  endtask

  // one 512-byte segment of c lost with three sent behind it, so the third duplicate ACK asks
  // for a 512-byte resend; with closed >= 0 the application then writes 512-byte messages back
  // to back to that connection, whose window is closed
  task lose_one(int c, int closed, int figure_index);
    btw_tcp_tb_msg writes[$];
    int index = venue_stat(c, VenueStatFastrxCount);
    int first_frame = env.frames.size();
    longint third;
    longint resend;
    int ahead;
    int busy;
    int f;
    venue_lose(c, tcpm_nxt(c));
    for (int i = 0; i < 4; i++) env.send_msg(c, 512);
    // 15 messages fill the closed connection's buffer to the point where a first beat waits
    if (closed >= 0) begin
      for (int i = 0; i < 15; i++) begin
        btw_tcp_tb_msg msg = env.make_msg(closed, 512);
        writes.push_back(msg);
        env.app.push(msg);
      end
    end
    for (int i = 0; i < 20000 && venue_stat(c, VenueStatFastrxCount) == index; i++)
      @(posedge env.ctl.clk);
    env.check(venue_stat(c, VenueStatFastrxCount) > index, $sformatf(
              "fast retransmit of connection %0d after the loss", c));
    env.wait_app();
    repeat (8) @(posedge env.ctl.clk);
    for (int i = first_frame; closed >= 0 && i < env.frames.size(); i++)
      env.check(env.frames[i].conn != closed || env.frames[i].length <= 1, $sformatf(
                "frame of %0d bytes on connection %0d with its window closed",
                env.frames[i].length, closed));
    if (venue_stat(c, VenueStatFastrxCount) == index) return;

    third = venue_fastrx_event(c, index, 0);
    resend = venue_fastrx_event(c, index, 1);
    f = env.first_frame_after(resend - 1);
    env.check(f >= 0 && env.frames[f].start == resend && env.frames[f].conn == c &&
              env.frames[f].length == 512, $sformatf(
              "resend of connection %0d at %0d is 512 bytes", c, resend));
    frames_between(third, resend, ahead, busy);
    if (closed >= 0) begin
      bit writing = writes[0].first_cycle >= 0 && writes[0].first_cycle <= third &&
          writes[$].last_cycle >= resend;
      foreach (writes[i]) env.check(writes[i].outcome == MsgCommit, $sformatf(
                                    "message %0d to the closed window committed", i));
      if (!writing) begin
        $display("fast retransmit of connection %0d from %0d to %0d, writes to connection %0d from %0d to %0d do not cover it (not a figure)",
                 c, third, resend, closed, writes[0].first_cycle, writes[$].last_cycle);
        return;
      end
    end
    if (ahead > 0) begin
      $display("fast retransmit of connection %0d after %0d cycles behind %0d frames on the wire for %0d cycles (not a figure)",
               c, resend - third, ahead, busy);
      return;
    end
    env.figure(figure_index, int'(resend - third), $sformatf(
               "connection %0d, third duplicate ACK at %0d", c, third));
  endtask

  // fast retransmits on an idle wire, then under full-rate writes to a closed window
  task test_fast_retrans();
    int c = 0;
    int closed = 1;
    env.setup();
    env.connect(c, 32'hFFFF_FFFF, 512, 65535, 1, 0);
    env.connect(closed, 32'hFFFF_FFFF, 1460, 65535, 1, 0);
    for (int round = 0; round < 4; round++) begin
      lose_one(c, -1, 5);
      env.drain();
    end

    for (int round = 0; round < 4; round++) begin
      env.set_venue_window(closed, 0);
      repeat (200) @(posedge env.ctl.clk);
      lose_one(c, closed, 6);
      env.set_venue_window(closed, 65535);
      env.drain();
    end
    env.require_figure(5);
    env.require_figure(6);
    env.final_checks();
  endtask

  virtual task run(string name);
    case (name)
      "smoke": test_smoke();
      "spec": test_spec();
      "endings": test_endings();
      "faults": test_faults();
      "full_rate": test_full_rate();
      "lifecycle": test_lifecycle();
      "bitflip": test_bitflip();
      "reset_mid": test_reset_mid();
      "b2b_tx": test_b2b_tx();
      "b2b_rx": test_b2b_rx();
      "fast_retrans": test_fast_retrans();
      default: env.check(0, $sformatf("unknown test %s", name));
    endcase
  endtask
endclass
