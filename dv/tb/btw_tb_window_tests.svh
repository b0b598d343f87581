// a held order's first beat after the record that closes a gap
typedef struct {
  longint beat_cycle;
  int     head;
  bit     head_valid;
} btw_tb_resume_t;

class btw_tb_window_tests extends btw_tb_rule_tests;
  localparam int ResumeLimit = 6;
  // an order decided this long before the closing record is surely queued
  localparam int HeldLead = 24;
  // the model's gap timer may expire up to this many cycles before the
  // design's, so a record merged that soon after the model's declaration may
  // have reached the design ahead of it, and not as the last hole's record
  localparam int DeclareSlack = 4;
  // an order starts only once the previous message's commit or abort op has
  // been applied, which the design does within this many cycles of its last beat
  localparam int EgressSettle = 8;

  bit             watching;
  longint         order_since[int];
  longint         starts           [$];
  bit             in_message;
  btw_tb_resume_t waiting          [$];
  int             resume_max            = -1;
  int             resume_count;
  int             closes_seen;
  int             seen_commits;
  int             seen_aborts;
  longint         declared_at           = -1;
  int             unsure;
  // underlyings in the order they were first queued, with withdrawn places
  int             places           [$];
  bit             withdrawn[int];
  btw_tb_msg      current;
  btw_tb_msg      started[longint];
  int             excluded_head;
  int             excluded_abort;
  int             resume_all_max        = -1;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  // resume at the ports

  function bit order_held(longint beat_cycle);
    foreach (order_since[und]) if (order_since[und] <= beat_cycle - HeldLead) return 1'b1;
    return 1'b0;
  endfunction

  // the egress is idle around the closing record's beat: the last message
  // ended long enough before it for its commit or abort op to be applied,
  // and none that started by then is still open
  function bit egress_idle(longint beat_cycle);
    if (env.tcp.last_end >= beat_cycle - EgressSettle) return 1'b0;
    if (env.tcp.open != null && env.tcp.open.first_cycle <= beat_cycle) return 1'b0;
    return 1'b1;
  endfunction

  function void watch_cycle();
    longint now = env.ctl.cycle;

    // a message end makes the design decide its underlying afresh, and after
    // an abort it waits for that decision, so a held order counts from there
    while (seen_commits < env.committed.size()) begin
      if (order_since.exists(env.committed[seen_commits].und))
        order_since[env.committed[seen_commits].und] = now;
      seen_commits++;
    end
    if (seen_aborts != env.aborts) begin
      foreach (order_since[und]) order_since[und] = now;
      seen_aborts = env.aborts;
    end

    // orders that the model holds, and since when; a new order takes the
    // tail of the queue and a withdrawn one keeps its place
    foreach (env.used[und]) begin
      int sell;
      int lots;
      longint qty;
      if (btw_model_armed() && btw_model_decide_now(und, sell, lots, qty)) begin
        if (!order_since.exists(und)) begin
          order_since[und] = now;
          queue_order(und);
        end
      end else if (order_since.exists(und)) begin
        order_since.delete(und);
        if (withdrawn.exists(und)) withdrawn[und] = 1'b1;
      end
    end

    // a message leaves the queue with the withdrawn places ahead of it, and
    // its underlying queues again if the model still has an order for it
    if (env.tcp.open != null) started[env.tcp.open.first_cycle] = env.tcp.open;
    if (env.tcp.open != current) begin
      if (current != null) begin
        int und = message_und(current);
        if (und >= 0) begin
          dequeue(und);
          if (order_since.exists(und)) queue_order(und);
        end
      end
      current = env.tcp.open;
    end
    // first beats of messages and of lone abort beats alike
    if (env.tcp.vif.tvalid === 1'b1) begin
      if (!in_message) starts.push_back(now);
      in_message = !(env.tcp.vif.tready === 1'b1 && env.tcp.vif.tlast === 1'b1);
    end

    while (env.gap_closes.size() != 0) begin
      btw_tb_close_t close = env.gap_closes.pop_front();
      closes_seen++;
      if (declared_at >= 0 && close.merge_cycle >= declared_at &&
          close.merge_cycle <= declared_at + DeclareSlack) begin
        unsure++;
        continue;
      end
      if (btw_model_inhibit() || !btw_model_armed()) continue;
      if (!egress_idle(close.beat_cycle) || !order_held(close.beat_cycle)) continue;
      waiting.push_back('{beat_cycle: close.beat_cycle, head: places.size() != 0 ? places[0] : -1,
                        head_valid: places.size() != 0 && !withdrawn[places[0]]});
    end

    while (waiting.size() != 0) begin
      longint first = -1;
      foreach (starts[i]) begin
        if (starts[i] > waiting[0].beat_cycle) begin
          first = starts[i];
          break;
        end
      end
      if (first < 0 && now <= waiting[0].beat_cycle + 200) break;
      if (first < 0) begin
        env.check(0, $sformatf(
                  "no order started after the record of cycle %0d closed the gap with an order held",
                  waiting[0].beat_cycle
                  ));
      end else if (!started.exists(first) && now <= first + 2) begin
        // the message monitor opens a message at the next clock edge
        break;
      end else if (started.exists(
              first
          ) && started[first].data.size() == 0 && now <= waiting[0].beat_cycle + 200) begin
        break;
      end else begin
        int resume = int'(first - waiting[0].beat_cycle);
        int und = started.exists(first) ? message_und(started[first]) : -1;
        if (resume > resume_all_max) resume_all_max = resume;
        // the figure holds for the order at the head of the queue
        if (!started.exists(first)) begin
          excluded_abort++;
          void'(waiting.pop_front());
          continue;
        end
        if (!waiting[0].head_valid || und != waiting[0].head) begin
          excluded_head++;
          void'(waiting.pop_front());
          continue;
        end
        resume_count++;
        if (resume > resume_max) resume_max = resume;
        env.check(resume <= ResumeLimit, $sformatf(
                  "held order's first beat %0d cycles after the record of cycle %0d that closed the gap, limit %0d",
                  resume,
                  waiting[0].beat_cycle,
                  ResumeLimit
                  ));
      end
      void'(waiting.pop_front());
    end
    while (starts.size() > 64) void'(starts.pop_front());
    foreach (started[cycle]) if (cycle < now - 1000) started.delete(cycle);
  endfunction

  function void queue_order(int und);
    if (!withdrawn.exists(und)) places.push_back(und);
    withdrawn[und] = 1'b0;
  endfunction

  function void dequeue(int und);
    int at = -1;
    foreach (places[i]) if (places[i] == und && at < 0) at = i;
    if (at < 0) return;
    for (int i = at; i >= 0; i--) begin
      if (i == at || withdrawn[places[i]]) begin
        withdrawn.delete(places[i]);
        places.delete(i);
      end
    end
  endfunction

  // the underlying named by a message's instrument field, or -1
  function int message_und(btw_tb_msg msg);
    bit known;
    int unsigned instrument;
    instrument =
        btw_tb_uint_t'(env.field_value(msg, env.reg_value(BTW_FIELD_INSTRUMENT), 4, known));
    return known ? btw_model_und_of_instrument(int'(instrument)) : -1;
  endfunction

  task watch_resume();
    watching = 1'b1;
    env.gap_closes.delete();
    in_message = env.tcp.vif.tvalid === 1'b1;
    current    = env.tcp.open;
    places.delete();
    withdrawn.delete();
    seen_commits = env.committed.size();
    seen_aborts  = env.aborts;
    fork
      while (watching) begin
        @(negedge env.ctl.clk);
        watch_cycle();
      end
    join_none
  endtask

  task report_resume(int at_least);
    watching = 1'b0;
    repeat (220) @(posedge env.ctl.clk);
    @(negedge env.ctl.clk);
    watch_cycle();
    $display(
        "resume max %0d cycles over %0d gap closes with the held order at the head of the queue",
        resume_max, resume_count);
    $display(
        "  %0d gap closes; not measured: %0d within %0d cycles of a declaration, %0d first start not the queue's head, %0d first start an abort beat; %0d cycles at most over every close resolved",
        closes_seen, unsure, DeclareSlack, excluded_head, excluded_abort, resume_all_max);
    env.check(resume_count >= at_least, $sformatf(
              "%0d gap closes measured with an order held and the egress idle, expected at least %0d",
              resume_count,
              at_least
              ));
  endtask

  // frames

  function btw_tb_frame run_frame(int line, longint unsigned first, int count, int opt, int side,
                                  int qty);
    btw_tb_record_t records[$];
    for (int r = 0; r < count; r++) records.push_back('{opt: opt, side: side, qty: qty + r});
    return feed_frame(line, first, records);
  endfunction

  // numbers first to first + count - 1 on one line in frames of up to 8
  task send_span(int line, longint unsigned first, int count, int opt);
    for (int n = 0; n < count; n += 8) begin
      int size = count - n < 8 ? count - n : 8;
      env.send(line, run_frame(line, first + n, size, opt, n % 2, 1 + n % 13));
    end
  endtask

  task hole_with_order(longint unsigned seq);
    int started = env.messages_started;
    env.send(0, single(0, seq + 1, 7, 0, 10));
    env.wait_quiet(200);
    env.check(env.messages_started == started, $sformatf("no hedge while %0d is missing", seq));
  endtask

  // the record that fills the last hole, behind each op that can precede it

  task test_resume();
    longint unsigned seq = 20000;
    int unsigned args[8] = '{default: 0};
    int unsigned done;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    watch_resume();

    $display("resume: failed verdict ahead from cycle %0d", env.ctl.cycle);
    // a failed verdict of the same session just ahead, or in the same cycle
    for (int offset = -1; offset <= 2; offset++) begin
      btw_tb_frame bad;
      hole_with_order(seq);
      bad = single(0, seq + 2, 8, 0, 1);
      bad.mac_error = 1'b1;
      send_pair(bad, 0, single(1, seq, 8, 0, 1), 3 + offset);
      env.wait_quiet();
      env.check_state();
      seq += 2;
    end

    $display("resume: session command ahead from cycle %0d", env.ctl.cycle);
    // a session command of another session just ahead: the doorbell is swept
    // across the filling record's beat
    for (int delay = 0; delay < 24; delay++) begin
      int op = delay % 2 ? BTW_OP_SESSION_DISABLE : BTW_OP_SESSION_ENABLE;
      int unsigned target;
      hole_with_order(seq);
      args[0] = 3;
      args[1] = delay;
      for (int i = 0; i < 3; i++) env.reg_write(BTW_CMD_ARG0 + 4 * i, args[i]);
      wait_lines_idle();
      fork
        begin
          btw_tb_frame fill = single(1, seq, 8, 0, 1);
          fill.idle_before = delay;
          env.send(1, fill);
        end
        env.reg_write(BTW_CMD_OP, op);
      join
      target = env.reg_value(BTW_CMD_DONE);
      for (int i = 0; i < 100; i++) begin
        env.reg_read(BTW_CMD_DONE, done);
        if (done == target) break;
      end
      env.wait_quiet();
      env.check_state();
      seq += 2;
    end

    $display("resume: loss declaration ahead from cycle %0d", env.ctl.cycle);
    // a loss declaration of the same session just ahead; the declared hole
    // lies below the committed mark and the filled one above it. Line B's
    // frame stays open long enough for the order of the two to leave the
    // commit point at the gap close unchanged.
    env.reg_write(BTW_GAP_TIMER, 300);
    for (int delay = 0; delay < 14; delay++) begin
      int sent = env.mac[0].sent;
      env.send(0, single(0, seq + 1, 7, 0, 10));
      while (env.mac[0].sent == sent) @(posedge env.ctl.clk);
      declared_at = env.last_record_beat[0] + 3 + 2 + 300;
      env.send(0, single(0, seq + 3, 7, 0, 10));
      repeat (300 - 16 + delay) @(posedge env.ctl.clk);
      env.send(1, run_frame(1, seq + 2, 8, 8, 0, 1));
      env.wait_quiet();
      env.check_state();
      seq += 10;
    end
    env.reg_write(BTW_GAP_TIMER, 0);
    declared_at = -1;

    $display("resume: behind line A's tokens from cycle %0d", env.ctl.cycle);
    // the filling record behind line A's tokens: a frame of duplicates, cut
    // one beat after a record so that its verdict follows at once
    for (int offset = 0; offset < 36; offset++) begin
      btw_tb_frame old = run_frame(0, seq - 9, 8, 8, 0, 1);
      old.truncate(old.data.size() - 58 - 32 * (offset / 4) - 20);
      hole_with_order(seq);
      send_pair(old, 0, single(1, seq, 8, 0, 1), offset);
      env.wait_quiet();
      env.check_state();
      seq += 2;
    end

    $display("resume: same number on both lines from cycle %0d", env.ctl.cycle);
    // the same number on both lines in one cycle, line A's copy good or failed
    for (int a_fails = 0; a_fails < 2; a_fails++) begin
      btw_tb_frame a = single(0, seq, 8, 0, 1);
      hole_with_order(seq);
      if (a_fails) a.mac_error = 1'b1;
      send_pair(a, 0, single(1, seq, 8, 0, 1), 0);
      env.wait_quiet();
      env.check_state();
      seq += 2;
    end

    report_resume(40);
  endtask

  // use case 2: long fills fail while their hedges are mid-message, line B
  // carrying the same numbers 1 to 8 cycles behind and one more of its own on
  // the same underlying

  task test_fail_long();
    longint unsigned seq = 30000;
    setup_long_message();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;

    for (int outcome = 0; outcome < 3; outcome++) begin
      for (int delay = 1; delay <= 8; delay++) begin
        int kind = 4 * delay + outcome;
        int qty = 5 + 3 * delay;
        int aborts = env.aborts;
        btw_tb_frame a = run_frame(0, seq, 8, 7, delay % 2, qty);
        btw_tb_frame b = run_frame(1, seq + 1, 8, 7, delay % 2, qty + 1);
        btw_tb_frame a_sent = outcome != 1 ? failing(a, kind) : a;
        btw_tb_frame b_sent = outcome != 2 ? failing(b, kind + 1) : b;
        send_pair(a_sent, 0, b_sent, delay);
        env.send(0, a.copy());
        env.send(1, b.copy());
        env.wait_quiet();
        env.check_state();
        env.check(env.aborts > aborts || outcome == 1, $sformatf(
                  "outcome %0d, line B %0d cycles behind: the hedge on the egress aborted (%0d aborts)",
                  outcome,
                  delay,
                  env.aborts - aborts
                  ));
        seq += 9;
      end
    end
    env.check(env.commits > 0, $sformatf("%0d hedges committed", env.commits));
  endtask

  // use case 3: independent loss, duplication, failed copies and reordering on
  // each line, spans up to 512 covered by line B, then exactly 512 and 513

  function btw_tb_frame random_copy(int line, longint unsigned first, int count,
                                    ref int opt_list[$], longint unsigned draw);
    btw_tb_frame f = random_datagram(line, first, count, opt_list, draw);
    f.idle_before = env.rng.chance(60) ? 0 : env.rng.range(1, 40);
    return f;
  endfunction

  task random_burst(ref longint unsigned seq, ref int opt_list[$], input int datagrams);
    btw_tb_frame line_frames[2][$];
    btw_tb_frame late[$];
    for (int d = 0; d < datagrams; d++) begin
      int count = env.rng.range(1, 8);
      longint unsigned draw = env.rng.next64();
      bit intact[2];
      for (int line = 0; line < 2; line++) begin
        btw_tb_frame f = random_copy(line, seq, count, opt_list, draw);
        intact[line] = !env.rng.chance(12);
        if (intact[line]) line_frames[line].push_back(f);
        else if (env.rng.chance(50)) line_frames[line].push_back(failed_copy(f));
        if (env.rng.chance(6)) line_frames[line].push_back(f.copy());
      end
      if (!intact[0] && !intact[1]) late.push_back(random_copy(1, seq, count, opt_list, draw));
      seq += count;
    end
    foreach (late[i]) line_frames[1].push_back(late[i]);
    for (int line = 0; line < 2; line++) begin
      for (int i = 0; i + 1 < line_frames[line].size(); i++)
      if (env.rng.chance(10)) begin
        btw_tb_frame swap = line_frames[line][i];
        line_frames[line][i]   = line_frames[line][i+1];
        line_frames[line][i+1] = swap;
      end
      for (int i = 0; i < line_frames[line].size(); i++) env.send(line, line_frames[line][i]);
    end
  endtask

  // line A loses first to first + lost - 1 and delivers up to first + top;
  // line B follows with everything once line A is done
  task outage(longint unsigned first, int lost, int top, int opt);
    send_span(0, first + lost, top + 1 - lost, opt);
    wait_lines_idle();
    env.wait_quiet(100);
    send_span(1, first, top + 1, opt);
    env.wait_quiet();
  endtask

  task test_random_ab(int bursts = 30, int burst = 10);
    int und_list[$];
    int opt_list[$];
    int unsigned state;
    longint unsigned seq = 1 + env.rng.below(1 << 30);
    setup(1);
    random_tables(16, 48, und_list, opt_list);
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;
    watch_resume();

    for (int b = 0; b < bursts; b++) begin
      random_burst(seq, opt_list, burst);
      env.wait_quiet();
      // an outage on line A of up to 512 numbers, covered by line B
      if (b % 6 == 5) begin
        int lost = env.rng.range(20, 480);
        int top = env.rng.range(lost, 511);
        outage(seq, lost, top, opt_list[env.rng.below(opt_list.size())]);
        seq += top + 1;
      end
      if (b % 8 == 7 || b + 1 == bursts) env.check_state();
      else env.drain_events();
    end

    // a span of exactly 512 is covered
    outage(seq, 511, 511, opt_list[0]);
    seq += 512;
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, state);
    env.check(state[1:0] == 1, $sformatf("session live after a span of 512 (state %0d)", state[1:0]
              ));

    // one more makes the session stale until it is resynced
    begin
      int started;
      send_span(0, seq + 512, 1, opt_list[1]);
      env.wait_quiet();
      started = env.messages_started;
      send_span(1, seq, 512, opt_list[1]);
      env.wait_quiet();
      env.check_state();
      env.reg_read(BTW_SESSION_STATE, state);
      env.check(state[1:0] == 3, $sformatf(
                "session stale after a span of 513 (state %0d)", state[1:0]));
      env.check(env.messages_started == started, "no hedge while the session is stale");
      seq += 513;
      env.session_enable(0, seq);
      random_burst(seq, opt_list, burst);
      env.wait_quiet();
      env.check_state();
    end
    report_resume(1);
    env.check(env.commits > 0, $sformatf("two-line traffic committed %0d hedges", env.commits));
  endtask

  // corner cases of the two lines

  // the same numbers on both lines in one cycle, each copy good or failed
  task test_same_cycle();
    longint unsigned seq = 40000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 70;
    for (int k = 0; k < 8; k++) begin
      int count = k < 4 ? 1 : 8;
      btw_tb_frame a = run_frame(0, seq, count, 7, k % 2, 4 + k);
      btw_tb_frame b = run_frame(1, seq, count, 7, k % 2, 4 + k);
      send_pair(k[0] ? failing(a, k) : a, 0, k[1] ? failing(b, k + 1) : b, 0);
      if (k[0] && k[1]) env.send(0, a.copy());
      env.wait_quiet();
      env.check_state();
      seq += count;
    end
  endtask

  // a frame beyond the window fails, then one is good and makes the session stale
  task test_wide_gap();
    longint unsigned seq = 50000;
    btw_tb_frame far;
    int unsigned state;
    int started;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.send(0, single(0, seq, 7, 0, 10));
    env.wait_quiet();
    far = single(0, seq + 700, 7, 0, 10);
    far.mac_error = 1'b1;
    env.send(0, far);
    env.send(1, single(1, seq + 1, 7, 1, 10));
    env.wait_quiet();
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, state);
    env.check(state[1:0] == 1, "a failed frame beyond the window is forgotten");

    started = env.messages_started;
    env.send(0, single(0, seq + 600, 7, 0, 10));
    env.wait_quiet();
    env.send(1, run_frame(1, seq + 2, 8, 7, 0, 3));
    env.wait_quiet();
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, state);
    env.check(state[1:0] == 3, "a good frame beyond the window makes the session stale");
    env.check(env.messages_started == started, "no hedge while the session is stale");
    env.session_enable(0, seq + 601);
    env.wait_quiet();
    env.check(env.messages_started > started, "the held hedge goes out after the resync");
    env.check_state();
  endtask

  // a failed frame on line A rolls back just before line B closes the gap;
  // line B holds a copy of its first number, which is replayed
  task test_rollback_gap();
    longint unsigned seq = 60000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    watch_resume();
    for (int offset = -4; offset <= 4; offset++) begin
      btw_tb_frame bad = run_frame(0, seq + 2, 2, 8, 1, 3);
      btw_tb_frame fill = single(1, seq, 8, 0, 1);
      hole_with_order(seq);
      bad.extend(96);
      fill.idle_before = 3 + offset;
      send_pair(bad, 0, run_frame(1, seq + 2, 1, 8, 1, 3), 4);
      env.send(1, fill);
      env.wait_quiet();
      env.check_state();
      seq += 3;
    end
    report_resume(5);
  endtask

  // line A's 8-record frame fails while line B carries the same numbers, so B's 8 parked
  // copies are replayed behind A's rollback. B's own verdict follows 1 or 2 cycles behind
  // A's, and B's next frame starts right after it or up to 3 idle cycles later.

  function btw_tb_frame backlog_frame(int line, longint unsigned first, int count, int round,
                                      bit vlan);
    btw_tb_record_t records[$];
    btw_tb_frame f = new();
    for (int r = 0; r < count; r++)
    records.push_back('{opt: (r + round) % 2 ? 9 : 7, side: (r / 2 + round) % 2,
                      qty: 3 + r + round % 5});
    f.build(vlan, line ? BTW_TB_IP_B : BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION, first, records);
    f.name = $sformatf("backlog%0d_line%0d", round, line);
    return f;
  endfunction

  task test_verdict_backlog();
    longint unsigned seq = 70000;
    int round = 0;
    int tightest = 0;
    if (!env.line_b) begin
      env.check(0, "verdict_backlog needs line B");
      return;
    end
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 70;

    for (int lag = 1; lag <= 2; lag++) begin
      for (int spacing = 0; spacing < 4; spacing++) begin
        for (int variant = 0; variant < 3; variant++) begin
          int count = 1 + (round * 3) % 8;
          int parked = env.reg_value(BTW_COUNTER0 + 4 * BTW_CNT_WIN_PARKED);
          int replayed = env.reg_value(BTW_COUNTER0 + 4 * BTW_CNT_WIN_REPLAYED);
          btw_tb_frame a = backlog_frame(0, seq, 8, round, 1'b0);
          btw_tb_frame b = backlog_frame(1, seq, 8, round, 1'b0);
          btw_tb_frame b_next = backlog_frame(1, seq + 8, count, round + 1, variant == 1);
          longint a_end;
          longint b_end;
          longint b_record;

          // the failure leaves the frame's length, so both verdicts keep their distance
          if (round % 2) a.corrupt_payload();
          else a.mac_error = 1'b1;
          b_next.idle_before = spacing;
          send_pair(a, 0, b, lag);
          env.send(1, b_next);
          // line A's copy of the next numbers, after line B's
          if (variant == 2) begin
            btw_tb_frame a_next = backlog_frame(0, seq + 8, count, round + 1, 1'b0);
            a_next.idle_before = lag + spacing + 2;
            env.send(0, a_next);
          end
          env.wait_quiet();
          env.check_state();

          a_end = env.mac[0].ends[env.mac[0].ends.size()-(variant==2?2 : 1)];
          b_end = env.mac[1].ends[env.mac[1].ends.size()-2];
          b_record = env.mac[1].first_records[env.mac[1].first_records.size()-1];
          env.check(b_end - a_end == lag, $sformatf(
                    "round %0d: line B's verdict %0d cycles behind line A's, intended %0d",
                    round,
                    b_end - a_end,
                    lag
                    ));
          env.check(
              b_record - b_end >= 9 && (spacing != 0 || variant == 1 || b_record - b_end == 9),
              $sformatf(
              "round %0d: line B's next record %0d cycles after its verdict beat (idle %0d, tag %0d)",
              round,
              b_record - b_end,
              spacing,
              variant == 1
              ));
          if (b_record - b_end == 9) tightest++;
          // line A's later copies of the next numbers are parked on line B's open frame
          env.check(env.reg_value(BTW_COUNTER0 + 4 * BTW_CNT_WIN_PARKED
                    ) - parked == 8 + (variant == 2 ? count : 0) && env.reg_value(
                    BTW_COUNTER0 + 4 * BTW_CNT_WIN_REPLAYED) - replayed == 8, $sformatf(
                    "round %0d: the model parks %0d copies and replays 8 (%0d parked, %0d replayed)",
                    round,
                    8 + (variant == 2 ? count : 0),
                    env.reg_value(
                        BTW_COUNTER0 + 4 * BTW_CNT_WIN_PARKED
                    ) - parked,
                    env.reg_value(
                        BTW_COUNTER0 + 4 * BTW_CNT_WIN_REPLAYED
                    ) - replayed
                    ));
          seq += 8 + count;
          round++;
        end
      end
    end
    $display(
        "verdict_backlog: %0d rounds, %0d with line B's next record 9 cycles after its verdict",
        round, tightest);
    env.check(env.commits > 0, $sformatf("%0d hedges committed", env.commits));
  endtask

  virtual task run(string name);
    case (name)
      "verdict_backlog": test_verdict_backlog();
      "resume": test_resume();
      "fail_long": test_fail_long();
      "random_ab": test_random_ab();
      "same_cycle": test_same_cycle();
      "wide_gap": test_wide_gap();
      "rollback_gap": test_rollback_gap();
      default: super.run(name);
    endcase
  endtask
endclass
