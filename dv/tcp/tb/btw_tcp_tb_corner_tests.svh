// a copy of each venue data segment that fails its checks, just ahead of the segment
class btw_tcp_tb_fail_filter extends btw_tcp_tb_rx_filter;
  int conn;
  int count;
  int left;

  function new(int conn, int left);
    this.conn = conn;
    this.left = left;
  endfunction

  virtual function void apply(btw_tcp_tb_frame frame, ref btw_tcp_tb_frame out[$]);
    if (left > 0 && frame.conn == conn && frame.payload_length > 0 &&
        frame.verdict == VerdictGood) begin
      btw_tcp_tb_frame bad = frame.copy();
      bad.from_venue = 1'b0;
      bad.corrupt(count++ % 2 == 0);
      out.push_back(bad);
      left--;
    end
    out.push_back(frame);
  endfunction
endclass

class btw_tcp_tb_corner_tests extends btw_tcp_tb_tests;
  function new(btw_tcp_tb_env env);
    super.new(env);
  endfunction

  // the venue's next sequence number when it has sent only application data
  function int unsigned venue_next(int c);
    return env.venue_iss[c] + 1 + env.rx_sent[c];
  endfunction

  function btw_tcp_tb_frame venue_ack(int c, int unsigned ack, int window);
    btw_tcp_tb_frame f = new();
    byte unsigned none[$];
    f.build(env.venue_mac(c), env.engine_mac(c), env.tag_enable[c], 100 + c, VenueIpBase + c,
            EngineIp, VenuePortBase + c, EnginePortBase + c, venue_next(c), ack, 8'h10, window,
            none);
    f.conn = c;
    return f;
  endfunction

  task wait_frame_start(int c, output int index, input int limit = 20000);
    int seen = env.frames.size();
    index = -1;
    for (int i = 0; i < limit && index < 0; i++) begin
      @(posedge env.ctl.clk);
      if (env.tx.in_frame && env.tx.start == env.ctl.cycle) index = seen;
    end
  endtask

  // T1: back-to-back messages on the fast path, each once, and fast retransmits under them
  task test_t1_fast_path();
    test_b2b_tx();
    env.reset_dut(8);
    test_fast_retrans();
  endtask

  // T2: the buffer filled exactly with UNA at every byte offset of a word, the segment at
  // UNA lost, and its retransmission checked against the committed bytes
  task test_t2_wrap();
    int c = 0;
    int unsigned una;
    int unsigned nxt;
    int lengths[$] = '{512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 496, 512};
    env.setup();
    env.connect(c, 32'h0000_FFEF);
    for (int offset = 0; offset < 16; offset++) begin
      int shift = int'((offset - tcpm_nxt(c)) & 15);
      if (shift != 0) env.send_msg(c, shift);
      env.drain();
      env.conn_read(c, ConnSndUna, una);
      env.check(una[3:0] == 4'(offset), $sformatf("UNA 0x%08x at offset %0d of its word", una,
                                                 offset));
      venue_mute(c, 1);
      venue_lose(c, una);
      foreach (lengths[k]) env.send_msg(c, lengths[k]);
      env.wait_app();
      repeat (50) @(posedge env.ctl.clk);
      env.conn_read(c, ConnSndUna, una);
      env.conn_read(c, ConnSndNxt, nxt);
      env.check(nxt - una == 8176, $sformatf("buffer filled to %0d bytes, expected 8176", nxt - una));
      venue_mute(c, 0);
      env.drain();
    end
    env.final_checks();
  endtask

  // T3: CLOSE and ABORT against a committing last beat, and during a stretching frame
  task test_t3_close_race();
    int offsets[int];
    int c = 0;
    env.setup();
    for (int attempt = 0; attempt < 24; attempt++) begin
      btw_tcp_tb_msg msg;
      int resp;
      bit use_abort = attempt % 6 == 5;
      env.connect(c);
      env.send_msg(c, 16);
      env.drain();
      msg = env.make_msg(c, 64);
      env.set_takes(c, TcpmTakesRace);
      fork
        env.app.push(msg);
        begin
          repeat (attempt % 12) @(negedge env.ctl.clk);
          // address and data together in the first sweep, so its offsets step one cycle apiece
          env.host.write(RegCommand, {22'h0, use_abort ? CmdAbort : CmdClose, 5'h0, 3'(c)}, resp,
                         attempt < 12 ? 0 : 99);
        end
      join
      env.wait_app();
      if (msg.last_cycle >= 0) begin
        int offset = int'(env.host.command_applied - msg.last_cycle);
        offsets[offset] = 1;
        if (env.trace)
          $display("trace %0d: attempt %0d command applied %0d cycles from the last beat",
                   env.ctl.cycle, attempt, offset);
      end
      for (int i = 0; i < 100; i++) @(posedge env.ctl.clk);
      env.set_takes(c, TcpmTakesNo);
      if (use_abort) begin
        env.expect_closed(c, CloseHostAbort);
      end else begin
        for (int i = 0; i < 20000 && !venue_fin_seen(c); i++) @(posedge env.ctl.clk);
        env.check(venue_fin_seq(c) == tcpm_nxt(c), $sformatf(
                  "FIN at 0x%08x, final NXT 0x%08x", venue_fin_seq(c), tcpm_nxt(c)));
        env.drain();
        env.check_streams();
        venue_fin(c);
        env.expect_closed(c, CloseNormal);
      end
      env.tracked[c] = 1'b0;
      c = (c + 1) % 8;
    end
    for (int offset = -2; offset <= 2; offset++)
      env.check(offsets.exists(offset), $sformatf("CLOSE applied %0d cycles from the last beat", offset));

    // the same against a holding last beat: the decision comes after the stop, so REJ_CONN
    offsets.delete();
    for (int attempt = 0; attempt < 12; attempt++) begin
      btw_tcp_tb_msg msg;
      int resp;
      bit use_abort = attempt % 4 == 3;
      env.connect(c);
      env.send_msg(c, 16);
      env.drain();
      msg = env.make_msg(c, 64, EndHold, 1'b1, 8);
      env.set_takes(c, TcpmTakesRace);
      fork
        env.app.push(msg);
        begin
          repeat (attempt) @(negedge env.ctl.clk);
          env.host.write(RegCommand, {22'h0, use_abort ? CmdAbort : CmdClose, 5'h0, 3'(c)}, resp,
                         0);
        end
      join
      env.wait_app();
      for (int i = 0; i < 100; i++) @(posedge env.ctl.clk);
      env.set_takes(c, TcpmTakesNo);
      if (msg.last_cycle >= 0) begin
        int offset = int'(env.host.command_applied - msg.last_cycle);
        offsets[offset] = 1;
        if (offset >= -2 && offset <= 2)
          env.check(msg.outcome == MsgRejConn, $sformatf(
                    "held message with %s applied %0d cycles from its holding beat: outcome %0d, expected REJ_CONN",
                    use_abort ? "ABORT" : "CLOSE", offset, msg.outcome));
      end
      if (use_abort) begin
        env.expect_closed(c, CloseHostAbort);
      end else begin
        for (int i = 0; i < 20000 && !venue_fin_seen(c); i++) @(posedge env.ctl.clk);
        env.check(venue_fin_seq(c) == tcpm_nxt(c), $sformatf(
                  "FIN at 0x%08x, final NXT 0x%08x", venue_fin_seq(c), tcpm_nxt(c)));
        env.drain();
        env.check_streams();
        venue_fin(c);
        env.expect_closed(c, CloseNormal);
      end
      env.tracked[c] = 1'b0;
      c = (c + 1) % 8;
    end
    for (int offset = -2; offset <= 2; offset++)
      env.check(offsets.exists(offset), $sformatf(
                "CLOSE or ABORT applied %0d cycles from a holding beat", offset));

    // a close while a held message's frame stretches
    env.connect(c);
    env.app.push(env.make_msg(c, 64, EndHold, 1'b1, 200));
    for (int i = 0; i < 400 && !env.tx.in_frame; i++) @(posedge env.ctl.clk);
    repeat (16) @(posedge env.ctl.clk);
    env.close(c);
    env.wait_app();
    for (int i = 0; i < 20000 && !venue_fin_seen(c); i++) @(posedge env.ctl.clk);
    env.check(venue_fin_seq(c) == tcpm_nxt(c), "FIN after a close during a stretching frame");
    venue_fin(c);
    env.expect_closed(c, CloseNormal);
    env.final_checks();
  endtask

  // T4: a dead connection with a full buffer must not block another connection
  task test_t4_dead_conn();
    btw_tcp_tb_msg stuck;
    btw_tcp_tb_msg other;
    btw_tcp_tb_event_t e;
    env.rto_init = 4;
    env.rto_max = 8;
    env.retry_limit = 3;
    env.setup();
    env.connect(0);
    env.connect(1);
    venue_mute(0, 1);
    env.set_takes(0, TcpmTakesRace);
    for (int i = 0; i < 16; i++) env.send_msg(0, 512);
    stuck = env.make_msg(0, 100);
    other = env.make_msg(1, 100);
    env.app.push(stuck);
    env.app.push(other);
    env.expect_closed(0, CloseRetryLimit, 400000);
    env.tracked[0] = 1'b0;
    for (int i = 0; i < 2000 && !(stuck.status_seen && other.status_seen); i++)
      @(posedge env.ctl.clk);
    env.check(stuck.status_seen && stuck.outcome == MsgRejConn,
              "message to the dead connection rejected within 2000 cycles");
    env.check(other.status_seen && other.outcome == MsgCommit,
              "message to the live connection committed within 2000 cycles");
    env.drain();
    env.final_checks();
  endtask

  // T5: a reset in mid-delivery; the consumer's open packet is ended by the lone discard beat
  task test_t5_rx_reset();
    env.setup();
    env.connect(0);
    env.consumer.ready_percent = 20;
    env.venue_send(0, 3000);
    for (int i = 0; i < 40000 && !env.consumer.open; i++) @(posedge env.ctl.clk);
    env.check(env.consumer.open, "consumer holds a packet open");
    env.reset_dut(4);
    env.consumer.ready_percent = 100;
    env.setup();
    env.connect(1);
    env.rx_exact[1] = 1'b1;
    env.venue_send(1, 1500);
    env.drain();
    env.check(env.consumer.discarded[0] >= 1, "the cut packet ends with the discard flag");
    env.final_checks();
  endtask

  // an abort beat with no message open
  task test_lone_abort();
    env.setup();
    env.connect(0);
    env.lone_abort();
    env.lone_abort();
    env.send_msg(0, 40);
    env.lone_abort();
    env.send_msg(0, 40, EndHold, 1'b0, 3);
    env.lone_abort();
    env.send_msg(0, 24, EndAbort);
    env.lone_abort();
    env.drain();
    env.check(tcpm_count(CntMsgLoneAbort) == 5, "five lone abort beats sent");
    env.final_checks();
  endtask

  // an ACK whose last beat moves in the cycle a data frame ends
  task test_ack_frame_end();
    env.setup();
    env.connect(0, 32'hFFFF_FFFF, 1460, 65535, 8, 2000);
    for (int attempt = 0; attempt < 12; attempt++) begin
      int index;
      int beats = (54 + 200 + 7) / 8;
      int unsigned acked = env.sent_end[0];
      btw_tcp_tb_frame ack;
      env.send_msg(0, 200);
      wait_frame_start(0, index);
      ack = venue_ack(0, acked, 65535);
      @(negedge env.ctl.clk);
      ack.idle_before = beats - 1 - 8 + (attempt % 3) - 1 - 1;
      if (ack.idle_before < 0) ack.idle_before = 0;
      env.rx.push(ack);
      env.drain();
    end
    env.final_checks();
  endtask

  // the venue's window falls to zero while a frame is on the wire, then opens
  task test_window_zero();
    int index;
    env.setup();
    env.connect(0);
    env.send_msg(0, 300);
    env.send_msg(0, 300);
    wait_frame_start(0, index);
    env.set_venue_window(0, 0);
    env.rx.push(venue_ack(0, env.sent_end[0], 0));
    for (int i = 0; i < 4; i++) env.send_msg(0, 200);
    repeat (6000) @(posedge env.ctl.clk);
    env.set_venue_window(0, 65535);
    env.drain();
    env.final_checks();
  endtask

  // a segment that overlaps the next expected byte
  task test_overlap();
    int frames;
    env.setup();
    env.connect(0);
    env.rx_exact[0] = 1'b1;
    frames = venue_stat(0, VenueStatFramesOut);
    venue_overlap(0, 20);
    for (int i = 0; i < 20; i++) begin
      env.venue_send(0, rng.range(8, 300));
      repeat (200) @(posedge env.ctl.clk);
    end
    env.drain();
    env.check(venue_stat(0, VenueStatFramesOut) - frames >= 40, $sformatf(
              "overlapping segments sent (%0d frames)", venue_stat(0, VenueStatFramesOut) - frames));
    env.final_checks();
  endtask

  // back-to-back received frames on one connection where the first fails
  task test_rx_fail_b2b();
    btw_tcp_tb_fail_filter fail;
    env.setup();
    env.connect(0);
    env.rx_exact[0] = 1'b1;
    fail = new(0, 20);
    env.rx.filter = fail;
    for (int i = 0; i < 20; i++) begin
      env.venue_send(0, rng.range(8, 300));
      repeat (200) @(posedge env.ctl.clk);
    end
    env.drain();
    env.rx.filter = null;
    env.check(fail.left == 0, "failing copies sent");
    env.final_checks();
  endtask

  // 512 and 513 bytes, and the venue's MSS below 512
  task test_len_512_513();
    env.setup();
    env.connect(0);
    env.connect(1, 32'hFFFF_FFFF, 300);
    for (int k = 0; k < 2; k++) begin
      int ending = k == 0 ? EndCommit : EndHold;
      env.send_msg(0, 512, ending);
      env.send_msg(0, 513, ending);
      env.send_msg(1, 300, ending);
      env.send_msg(1, 301, ending);
    end
    env.send_msg(0, 520, EndAbort);
    env.drain();
    env.check(env.outcomes[MsgRejLength] == 5, $sformatf("five messages too long (%0d)",
                                                         env.outcomes[MsgRejLength]));
    env.final_checks();
  endtask

  // a connection closing while one of its messages is on s_msg
  task test_close_mid_msg();
    btw_tcp_tb_msg msg;
    env.setup();
    env.connect(0);
    env.send_msg(0, 100);
    env.drain();
    msg = env.make_msg(0, 400);
    msg.gap_percent = 80;
    env.app.push(msg);
    while (msg.first_cycle < 0) @(posedge env.ctl.clk);
    env.close(0);
    env.wait_app();
    env.check(msg.outcome == MsgRejConn, "message open at the close rejected");
    for (int i = 0; i < 20000 && !venue_fin_seen(0); i++) @(posedge env.ctl.clk);
    env.check(venue_fin_seq(0) == tcpm_nxt(0), "FIN at the final NXT");
    venue_fin(0);
    env.expect_closed(0, CloseNormal);
    env.final_checks();
  endtask

  // a buffer filled exactly, with conn_ready following it
  task test_buffer_full();
    int unsigned una;
    int unsigned nxt;
    env.setup();
    env.connect(0);
    repeat (4) @(posedge env.ctl.clk);
    env.check(env.ctl.conn_ready[0] === 1'b1, "conn_ready with an empty buffer");
    env.check(env.ctl.conn_ready[1] === 1'b0, "conn_ready low for a closed connection");
    venue_mute(0, 1);
    for (int i = 0; i < 16; i++) env.send_msg(0, 512);
    repeat (3000) @(posedge env.ctl.clk);
    env.conn_read(0, ConnSndUna, una);
    env.conn_read(0, ConnSndNxt, nxt);
    env.check(nxt - una == 15 * 512, $sformatf("15 messages of 512 bytes taken (%0d bytes)", nxt - una));
    env.check(env.ctl.conn_ready[0] === 1'b0, "conn_ready low with 512 bytes free");
    venue_mute(0, 0);
    env.drain();
    env.final_checks();
  endtask

  // CLOSE while committed data waits on a closed window
  task test_close_deferred();
    env.setup();
    env.connect(0);
    env.send_msg(0, 64);
    env.drain();
    env.set_venue_window(0, 0);
    env.rx.push(venue_ack(0, env.sent_end[0], 0));
    repeat (200) @(posedge env.ctl.clk);
    for (int i = 0; i < 6; i++) env.send_msg(0, 200);
    env.wait_app();
    env.close(0);
    repeat (2000) @(posedge env.ctl.clk);
    env.check(!venue_fin_seen(0), "no FIN while committed data waits");
    env.set_venue_window(0, 65535);
    for (int i = 0; i < 40000 && !venue_fin_seen(0); i++) @(posedge env.ctl.clk);
    env.check(venue_fin_seq(0) == tcpm_nxt(0), $sformatf(
              "FIN at 0x%08x after the deferred data, final NXT 0x%08x", venue_fin_seq(0),
              tcpm_nxt(0)));
    venue_fin(0);
    env.expect_closed(0, CloseNormal);
    env.final_checks();
  endtask

  function void fix_ip_sum(btw_tcp_tb_frame f, int io);
    int unsigned sum;
    f.data[io+10] = 0;
    f.data[io+11] = 0;
    sum = f.ones_sum(io, 20, 0);
    f.data[io+10] = byte'(~sum >> 8);
    f.data[io+11] = byte'(~sum);
  endfunction

  // a pure ACK of c with one fault: an IPv4 field (with a good header checksum unless the
  // checksum is the fault), the TCP header, or the 4-tuple
  function btw_tcp_tb_frame faulty(int c, string fault);
    btw_tcp_tb_frame f = venue_ack(c, env.sent_end[c], env.last_window[c]);
    int io = f.ip_offset;
    int to = f.tcp_offset;
    f.name = fault;
    case (fault)
      "ethertype": begin
        f.data[io-2] = 8'h86;
        f.data[io-1] = 8'hDD;
      end
      "version": f.data[io] = 8'h65;
      "ihl": f.data[io] = 8'h46;
      "ip_sum": f.data[io+10] = ~f.data[io+10];
      "more_fragments": f.data[io+6] = f.data[io+6] | 8'h20;
      "fragment_offset": f.data[io+7] = 8'h01;
      "protocol": f.data[io+9] = 8'd17;
      "short_total": f.data[io+3] = 8'd39;
      "long_total": begin
        f.data[io+2] = byte'((f.data.size() - io + 1) >> 8);
        f.data[io+3] = byte'(f.data.size() - io + 1);
      end
      "tcp_sum": f.data[to+16] = ~f.data[to+16];
      "data_offset": f.data[to+12] = 8'hF0;
      "src_port": f.data[to+1] = f.data[to+1] ^ 8'h40;
      "dst_port": f.data[to+3] = f.data[to+3] ^ 8'h40;
      "src_ip": f.data[io+15] = f.data[io+15] ^ 8'h40;
      "dst_ip": f.data[io+19] = f.data[io+19] ^ 8'h40;
      "dst_mac": f.data[5] = f.data[5] ^ 8'h55;
      default: ;
    endcase
    if (fault != "ip_sum" && fault != "ethertype") fix_ip_sum(f, io);
    // a changed port or address keeps a good TCP checksum, so the frame fails only its match
    if (fault inside {"src_port", "dst_port", "src_ip", "dst_ip"}) begin
      int unsigned sum;
      f.data[to+16] = 0;
      f.data[to+17] = 0;
      sum = f.tcp_sum(f.field(io + 12, 4), f.field(io + 16, 4), to, 20);
      f.data[to+16] = byte'(~sum >> 8);
      f.data[to+17] = byte'(~sum);
    end
    void'(f.parse());
    return f;
  endfunction

  // receive drops by the first failing row, and segments that are only answered or dropped
  task test_rx_drops();
    string ip_faults[$] = '{"ethertype", "version", "ihl", "ip_sum", "more_fragments",
                            "fragment_offset", "protocol", "short_total", "long_total"};
    string tcp_faults[$] = '{"tcp_sum", "data_offset"};
    string match_faults[$] = '{"src_port", "dst_port", "src_ip", "dst_ip"};
    int rows[4] = '{CntRxDropMac, CntRxDropIp, CntRxDropTcp, CntRxDropMatch};
    int want[4];
    int unsigned earlier[4];
    int unsigned value;
    int unsigned rcv_nxt;
    env.setup();
    env.connect(0);
    env.connect(1);
    env.configure(2);
    foreach (rows[r]) env.counter(rows[r], earlier[r]);

    // each fault alone, and two faults where the first row wins
    for (int c = 0; c <= 1; c++) begin
      btw_tcp_tb_frame f;
      foreach (ip_faults[k]) begin
        f = faulty(c, ip_faults[k]);
        env.check(f.verdict == VerdictIp, $sformatf("testbench parse of %s", ip_faults[k]));
        env.rx.push(f);
        want[1]++;
      end
      foreach (tcp_faults[k]) begin
        env.rx.push(faulty(c, tcp_faults[k]));
        want[2]++;
      end
      foreach (match_faults[k]) begin
        f = faulty(c, match_faults[k]);
        f.conn = -1;
        env.rx.push(f);
        want[3]++;
      end
      f = faulty(c, "protocol");
      f.corrupt(1'b1);
      env.rx.push(f);
      want[0]++;
      f = faulty(c, "more_fragments");
      f.data[f.tcp_offset+16] = ~f.data[f.tcp_offset+16];
      void'(f.parse());
      env.rx.push(f);
      want[1]++;
      f = faulty(c, "src_port");
      f.data[f.tcp_offset+16] = ~f.data[f.tcp_offset+16];
      void'(f.parse());
      f.conn = -1;
      env.rx.push(f);
      want[2]++;
      env.rx.push(faulty(c, "dst_mac"));
    end

    // the 4-tuple of a configured connection that is CLOSED
    env.rx.push(venue_ack(2, 0, 65535));
    want[3]++;
    for (int i = 0; i < 20000 && !env.rx.idle(); i++) @(posedge env.ctl.clk);
    repeat (100) @(posedge env.ctl.clk);
    foreach (rows[r]) begin
      env.counter(rows[r], value);
      env.check(value - earlier[r] == want[r], $sformatf("counter %0d: %0d more, expected %0d",
                                                      rows[r], value - earlier[r], want[r]));
    end

    // a SYN in ESTABLISHED is answered with a pure ACK, a segment without ACK is dropped
    for (int c = 0; c <= 1; c++) begin
      btw_tcp_tb_frame f;
      byte unsigned payload[$];
      int first;
      int answers;
      env.conn_read(c, ConnRcvNxt, rcv_nxt);
      env.check(rcv_nxt == venue_next(c), $sformatf("RCV_NXT 0x%08x of connection %0d", rcv_nxt,
                                                    c));
      for (int k = 0; k < 2; k++) begin
        first = env.frames.size();
        f = new();
        f.build(env.venue_mac(c), env.engine_mac(c), env.tag_enable[c], 100 + c,
                VenueIpBase + c, EngineIp, VenuePortBase + c, EnginePortBase + c,
                k == 0 ? env.venue_iss[c] : venue_next(c), k == 0 ? 0 : env.sent_end[c],
                k == 0 ? 8'h02 : 8'h12, env.last_window[c], payload, 1460);
        f.conn = c;
        env.rx.push(f);
        repeat (1000) @(posedge env.ctl.clk);
        answers = 0;
        for (int j = first; j < env.frames.size(); j++) begin
          if (env.frames[j].conn != c) continue;
          answers++;
          env.check(!env.frames[j].error && env.frames[j].flags == (1 << FlagAck) &&
                    env.frames[j].length == 0 && env.frames[j].seq == env.sent_end[c] &&
                    env.frames[j].ack == venue_next(c), $sformatf(
                    "answer to a SYN on connection %0d: flags 0x%02x seq 0x%08x ack 0x%08x length %0d, expected a pure ACK at 0x%08x of 0x%08x",
                    c, env.frames[j].flags, env.frames[j].seq, env.frames[j].ack,
                    env.frames[j].length, env.sent_end[c], venue_next(c)));
        end
        env.check(answers == 1, $sformatf("%0d frames answer a SYN on connection %0d", answers,
                                          c));
      end

      for (int i = 0; i < 20; i++) payload.push_back(byte'(rng.below(256)));
      first = env.frames.size();
      f.build(env.venue_mac(c), env.engine_mac(c), env.tag_enable[c], 100 + c, VenueIpBase + c,
              EngineIp, VenuePortBase + c, EnginePortBase + c, venue_next(c), 0, 8'h08,
              env.last_window[c], payload);
      f.conn = c;
      env.rx.push(f);
      repeat (1000) @(posedge env.ctl.clk);
      for (int j = first; j < env.frames.size(); j++)
        env.check(env.frames[j].conn != c, $sformatf(
                  "frame with flags 0x%02x after a segment without ACK on connection %0d",
                  env.frames[j].flags, c));
      env.conn_read(c, ConnState, value);
      env.check(value[3:0] == StEstablished, $sformatf("connection %0d state %0d", c, value[3:0]));
      env.reg_expect(env.conn_reg(c, ConnRcvNxt), venue_next(c), 32'hFFFF_FFFF, " (RCV_NXT)");
    end

    // both connections still carry data each way
    foreach (env.rx_exact[c]) env.rx_exact[c] = c < 2;
    for (int c = 0; c <= 1; c++) begin
      env.venue_send(c, 300);
      env.send_msg(c, 100);
    end
    env.drain();
    env.final_checks();
  endtask

  // the three message figures, one message at a time on an idle wire
  task test_figures();
    env.setup();
    env.connect(0);
    env.connect(3);
    for (int i = 0; i < 60; i++) begin
      int c = i % 2 ? 3 : 0;
      int ending = rng.chance(50) ? EndHold : EndCommit;
      env.app.push(env.make_msg(c, rng.range(1, 512), ending, rng.chance(80), rng.range(0, 90)));
      env.drain();
    end
    env.message_figures();
    env.require_figure(0);
    env.require_figure(1);
    env.require_figure(2);
    env.final_checks();
  endtask

  virtual task run(string name);
    case (name)
      "t1_fast_path": test_t1_fast_path();
      "t2_wrap": test_t2_wrap();
      "t3_close_race": test_t3_close_race();
      "t4_dead_conn": test_t4_dead_conn();
      "t5_rx_reset": test_t5_rx_reset();
      "lone_abort": test_lone_abort();
      "ack_frame_end": test_ack_frame_end();
      "window_zero": test_window_zero();
      "overlap": test_overlap();
      "rx_fail_b2b": test_rx_fail_b2b();
      "len_512_513": test_len_512_513();
      "close_mid_msg": test_close_mid_msg();
      "buffer_full": test_buffer_full();
      "close_deferred": test_close_deferred();
      "figures": test_figures();
      "rx_drops": test_rx_drops();
      default: super.run(name);
    endcase
  endtask
endclass
