// directed scenarios, then random traffic

typedef struct {
  int   s;
  seq_t first;
  int   count;
  bit   good;
  int   index;
} send_t;

task automatic sc_in_order();
  int   t = 0;
  seq_t n = 1000;
  command(0, SES_ENABLE, 0, n);
  t = 3;
  for (int f = 0; f < 24; f++) begin
    int count = $urandom_range(MaxRecords, 1);
    t = frame(LineA, t, 0, n, count) + $urandom_range(12, 6);
    n += seq_t'(count);
  end
  run(0);
  finish("in order on line A");
endtask

task automatic sc_loss_covered();
  int   ta = 10;
  int   tl = 50;
  seq_t n = 5000;
  command(0, SES_ENABLE, 1, n);
  for (int f = 0; f < 40; f++) begin
    int count = $urandom_range(MaxRecords, 1);
    if ($urandom_range(3, 0) != 0) ta = frame(LineA, ta, 1, n, count) + $urandom_range(10, 6);
    else ta += 20;
    tl = frame(LineB, tl, 1, n, count) + $urandom_range(10, 6);
    n += seq_t'(count);
  end
  run(0);
  finish("loss on line A covered by line B");
endtask

task automatic sc_same_cycle();
  int   t = 10;
  seq_t n = 70000;
  command(0, SES_ENABLE, 2, n);
  for (int f = 0; f < 20; f++) begin
    int count = $urandom_range(MaxRecords, 1);
    void'(frame(LineA, t, 2, n, count));
    t = frame(LineB, t, 2, n, count) + $urandom_range(10, 6);
    n += seq_t'(count);
  end
  // late copies of the first frames
  void'(frame(LineA, t + 20, 2, 70000, 8));
  void'(frame(LineB, t + 21, 2, 70004, 8));
  run(0);
  finish("same numbers on both lines in one cycle");
endtask

task automatic sc_reorder();
  int t = 10;
  seq_t firsts[$];
  int counts[$];
  seq_t n = 123456789;
  command(0, SES_ENABLE, 3, n);
  for (int f = 0; f < 30; f++) begin
    int count = $urandom_range(MaxRecords, 1);
    firsts.push_back(n);
    counts.push_back(count);
    n += seq_t'(count);
  end
  // swap frames inside groups of three
  for (int g = 0; g + 2 < firsts.size(); g += 3) begin
    int   a = g + $urandom_range(2, 0);
    int   b = g + $urandom_range(2, 0);
    seq_t first = firsts[a];
    int   count = counts[a];
    firsts[a] = firsts[b];
    counts[a] = counts[b];
    firsts[b] = first;
    counts[b] = count;
  end
  foreach (firsts[f]) t = frame(LineA, t, 3, firsts[f], counts[f]) + $urandom_range(10, 6);
  run(0);
  finish("reordering within the window");
endtask

task automatic sc_failures();
  int   ta = 10;
  int   tl = 30;
  seq_t n = 900;
  seq_t again_first[$];
  int   again_count[$];
  command(0, SES_ENABLE, 4, n);
  for (int f = 0; f < 30; f++) begin
    int count = $urandom_range(MaxRecords, 1);
    bit good = $urandom_range(3, 0) != 0;
    ta = frame(LineA, ta, 4, n, count, good) + $urandom_range(10, 6);
    // line B sometimes overlaps line A's open frame, sometimes follows it
    if ($urandom_range(1, 0) != 0) tl = frame(LineB, tl, 4, n, count) + $urandom_range(10, 6);
    if (!good) begin
      again_first.push_back(n);
      again_count.push_back(count);
    end
    n += seq_t'(count);
  end
  // a frame whose only copy fails leaves its numbers open until resent
  ta = frame(LineA, ta + 10, 4, n, 3, 1'b0) + 10;
  again_first.push_back(n);
  again_count.push_back(3);
  foreach (again_first[k]) ta = frame(LineA, ta + 10, 4, again_first[k], again_count[k]) + 6;
  run(0);
  finish("failed verdicts and rollback");
endtask

task automatic sc_span();
  int t = 10;
  int start;
  // a span of exactly 512 numbers is covered
  command(0, SES_ENABLE, 0, 0);
  t = frame(LineA, t, 0, 511, 1) + 20;
  for (seq_t n = 0; n < 511; n += 8) begin
    int count = n + 8 > 511 ? 511 - int'(n) : 8;
    t = frame(LineB, t, 0, n, count) + 6;
  end
  // one more number makes the session stale
  command(t + 20, SES_RESYNC, 0, 10000);
  t = frame(LineA, t + 40, 0, 10512, 1) + 20;
  t = frame(LineA, t, 0, 10000, 4) + 20;
  command(t + 40, SES_RESYNC, 0, 20480);
  // a whole window committed behind one pending number moves E by 512, here
  // from slot 0 round to slot 0
  start = t + 60;
  void'(frame(LineA, start, 0, 20480, 1, 1'b1, 4, 3200));
  t = start;
  for (seq_t n = 20481; n < 20992; n += 8) begin
    t = frame(LineB, t + 10, 0, n, n + 8 > 20992 ? 20992 - int'(n) : 8) + 6;
  end
  if (t > start + 3190) $fatal(1, "bench: the frame on line A closes too early");
  void'(frame(LineB, start + 3220, 0, 20992, 8));
  run(0);
  finish("span of 512 covered and 513 stale");
endtask

task automatic sc_beyond_failed();
  int t = 10;
  command(0, SES_ENABLE, 1, 2000);
  t = frame(LineA, t, 1, 2000, 4) + 20;
  // wholly beyond the window in a frame that fails
  t = frame(LineA, t, 1, 2700, 3, 1'b0) + 20;
  // partly beyond, and failing
  t = frame(LineA, t, 1, 2512, 8, 1'b0) + 20;
  t = frame(LineA, t, 1, 2004, 8) + 20;
  // beyond the window in a good frame, then again once stale
  t = frame(LineB, t, 1, 2600, 2) + 20;
  t = frame(LineA, t, 1, 2700, 1) + 20;
  t = frame(LineA, t, 1, 2012, 3) + 20;
  command(t, SES_RESYNC, 1, 3000);
  t = frame(LineB, t + 10, 1, 3000, 3) + 20;
  run(0);
  finish("beyond the window in a failed frame");
endtask

task automatic sc_gap_timer();
  int t = 10;
  int lost_seen = 0;
  command(0, SES_ENABLE, 5, 100);
  // 101 to 149 commit with 100 missing: the timer starts at the first commit
  for (seq_t n = 101; n < 150; n += 7) t = frame(LineA, t, 5, n, 7) + 8;
  // a second hole at 150, opened before the first expiry
  t = frame(LineA, t + 20, 5, 151, 8) + 8;
  t = frame(LineA, t, 5, 159, 2) + 8;
  if (t > 390) $fatal(1, "bench: second hole opened too late (%0d)", t);
  run(400);
  foreach (seen_events[k]) begin
    if (seen_events[k].w0[31:24] == EVT_LOST) begin
      seq_t first = {seen_events[k].w2, seen_events[k].w1};
      seq_t want = lost_seen == 0 ? 100 : 150;
      if (first != want || seen_events[k].w3 != 1) begin
        fail($sformatf(
             "loss event %0d: first %0d count %0d, expected %0d count 1",
             lost_seen,
             first,
             seen_events[k].w3,
             want
             ));
      end
      lost_seen++;
    end
  end
  if (lost_seen != 2) fail($sformatf("%0d loss events, expected 2", lost_seen));
  finish("gap timer with the latched mark");
endtask

task automatic sc_timer_mark();
  int lost_seen = 0;
  // the mark is the committed one even while line B holds higher numbers
  command(0, SES_ENABLE, 4, 200);
  void'(frame(LineB, 10, 4, 205, 2, 1'b1, 4, 290));
  void'(frame(LineA, 20, 4, 201, 1));
  run(100);
  foreach (seen_events[k]) begin
    if (seen_events[k].w0[31:24] == EVT_LOST) begin
      seq_t first = {seen_events[k].w2, seen_events[k].w1};
      seq_t want = lost_seen == 0 ? 200 : 202;
      int   count = lost_seen == 0 ? 1 : 3;
      if (first != want || seen_events[k].w3 != count) begin
        fail($sformatf(
             "loss event %0d: first %0d count %0d, expected %0d count %0d",
             lost_seen,
             first,
             seen_events[k].w3,
             want,
             count
             ));
      end
      lost_seen++;
    end
  end
  if (lost_seen != 2) fail($sformatf("%0d loss events, expected 2", lost_seen));
  finish("gap timer mark below line B's open frame");
endtask

task automatic sc_timer_edges();
  int t;
  // the timer expires as a verdict of its session moves the commit point.
  // The declaration waits a cycle and covers only what lies above it, so
  // the slots the verdict freed take the numbers 612 to 614 later.
  command(0, SES_ENABLE, 3, 100);
  void'(frame(LineA, 10, 3, 100, 1, 1'b1, 4, 137));
  void'(frame(LineB, 20, 3, 101, 2));
  void'(frame(LineB, 40, 3, 104, 2));
  t = 200;
  for (seq_t n = 106; n <= 614; n += 8)
    t = frame(LineB, t, 3, n, n + 8 > 615 ? 615 - int'(n) : 8) + 6;
  // a failed verdict below the committed mark starts the period again
  command(0, SES_ENABLE, 2, 300);
  void'(frame(LineA, 300, 2, 301, 1));
  void'(frame(LineA, 320, 2, 304, 2));
  void'(frame(LineA, 340, 2, 302, 1, 1'b0, 4, 70));
  run(100);
  finish("gap timer against verdicts of its session");
endtask

task automatic sc_early_release();
  command(0, SES_ENABLE, 2, 3000);
  // the last hole filled alone
  void'(frame(LineA, 10, 2, 3001, 1));
  void'(frame(LineA, 40, 2, 3000, 1));
  must_release[42] = 1'b1;
  // line A's next number and line B's missing one in the same cycle
  void'(frame(LineA, 60, 2, 3003, 1));
  void'(frame(LineA, 90, 2, 3004, 1));
  void'(frame(LineB, 90, 2, 3002, 1));
  must_release[92] = 1'b1;
  // two holes, filled one cycle apart by the two lines
  void'(frame(LineA, 120, 2, 3007, 1));
  void'(frame(LineA, 150, 2, 3005, 1));
  void'(frame(LineB, 151, 2, 3006, 1));
  must_release[153] = 1'b1;
  // two holes, filled in one cycle by the two lines
  void'(frame(LineA, 180, 2, 3010, 1));
  void'(frame(LineA, 210, 2, 3008, 1));
  void'(frame(LineB, 210, 2, 3009, 1));
  must_release[212] = 1'b1;
  // the same last hole on both lines in one cycle
  void'(frame(LineA, 240, 2, 3012, 1));
  void'(frame(LineA, 270, 2, 3011, 1));
  void'(frame(LineB, 270, 2, 3011, 1));
  must_release[272] = 1'b1;
  // a rollback in the same cycle reopens holes behind the last one
  void'(frame(LineB, 300, 2, 3016, 1));
  void'(frame(LineA, 310, 2, 3014, 2, 1'b0, 4, 26));
  void'(frame(LineB, 340, 2, 3013, 1));
  void'(frame(LineA, 380, 2, 3014, 2));
  must_release[386] = 1'b1;
  // a rollback one cycle ahead
  void'(frame(LineB, 420, 2, 3020, 1));
  void'(frame(LineA, 430, 2, 3018, 2, 1'b0, 4, 25));
  void'(frame(LineB, 460, 2, 3017, 1));
  void'(frame(LineA, 500, 2, 3018, 2));
  must_release[506] = 1'b1;
  // new holes from line A in the cycle line B fills the last one
  void'(frame(LineB, 540, 2, 3022, 1));
  void'(frame(LineA, 570, 2, 3025, 1));
  void'(frame(LineB, 570, 2, 3021, 1));
  void'(frame(LineA, 600, 2, 3023, 2));
  must_release[606] = 1'b1;
  // a hole that lives for one merge slot
  void'(frame(LineA, 650, 2, 3027, 1));
  void'(frame(LineB, 650, 2, 3026, 1));
  must_release[652] = 1'b1;
  // a failed verdict just ahead lowers the top below the next record, which
  // is then no hole of its own
  command(0, SES_ENABLE, 6, 6000);
  void'(frame(LineB, 700, 6, 6001, 2, 1'b1, 40, 2));
  void'(frame(LineA, 705, 6, 6003, 1, 1'b0, 4, 35));
  void'(frame(LineA, 780, 6, 6000, 1));
  must_release[782] = 1'b1;
  run(0);
  finish("early inhibit release");
endtask

task automatic sc_commands();
  command(0, SES_ENABLE, 1, 100);
  void'(frame(LineA, 10, 1, 100, 4));
  // resync while line A's frame is open
  void'(frame(LineA, 40, 1, 104, 4));
  command(45, SES_RESYNC, 1, 500);
  // a disabled session
  void'(frame(LineB, 60, 3, 7, 3));
  void'(frame(LineA, 80, 1, 500, 4));
  // resync in a gap
  void'(frame(LineA, 120, 1, 510, 1));
  command(140, SES_RESYNC, 1, 600);
  // enable of an enabled session, and commands that meet tokens
  command(160, SES_ENABLE, 1, 700);
  void'(frame(LineB, 170, 1, 700, 6));
  command(174, SES_ENABLE, 4, 40);
  command(179, SES_DISABLE, 1);
  void'(frame(LineA, 172, 4, 40, 4));
  void'(frame(LineA, 200, 1, 706, 2));
  command(230, SES_ENABLE, 5, 50);
  command(230, SES_ENABLE, 6, 60);
  command(230, SES_ENABLE, 7, 70);
  void'(frame(LineA, 240, 5, 50, 2));
  void'(frame(LineB, 240, 6, 60, 2));
  void'(frame(LineA, 260, 7, 71, 2));
  command(300, SES_DISABLE, 7);
  run(0);
  finish("session commands");
endtask

// random traffic on both lines; bursts leave quiet time for the timer
task automatic sc_random(string name, int frames, int sessions, int loss, int dup, int reorder,
                         int fail_pct, longint period, bit resend, int cut = 0, int gap = 6,
                         bit port_timing = 1'b0);
  send_t sends     [   NumLines] [$];
  send_t late      [   NumLines] [$];
  int    late_at   [   NumLines] [$];
  int    resync_at [          $];
  seq_t  next      [NumSessions];
  int    t         [   NumLines];
  int    burst = 0;

  for (int s = 0; s < sessions; s++) begin
    next[s] = {$urandom(), $urandom()} >> 8;
    command(s, SES_ENABLE, s, next[s]);
  end
  for (int f = 0; f < frames; f++) begin
    send_t src;
    bit on[NumLines];
    bit any_failed = 1'b0;
    src.s = $urandom_range(99, 0) < 5 ? NumSessions - 1 : $urandom_range(sessions - 1, 0);
    src.count = $urandom_range(MaxRecords, 1);
    src.index = f;
    src.first = src.s < sessions ? next[src.s] : seq_t'(f * 8);
    if (src.s < sessions) next[src.s] += seq_t'(src.count);
    for (int x = 0; x < NumLines; x++) on[x] = $urandom_range(99, 0) >= loss;
    if (resend && !on[0] && !on[1]) on[$urandom_range(1, 0)] = 1'b1;
    for (int x = 0; x < NumLines; x++) begin
      if (!on[x]) continue;
      src.good = $urandom_range(99, 0) >= fail_pct;
      any_failed |= !src.good;
      sends[x].push_back(src);
      if ($urandom_range(99, 0) < dup) sends[x].push_back(src);
    end
    // a late copy covers whatever the two lines lost or failed
    if (resend && (any_failed || !on[0] || !on[1])) begin
      int x = $urandom_range(1, 0);
      src.good = 1'b1;
      late[x].push_back(src);
      late_at[x].push_back(f + $urandom_range(12, 4));
    end
    for (int x = 0; x < NumLines; x++) begin
      while (late[x].size() != 0 && (late_at[x][0] <= f || f == frames - 1)) begin
        sends[x].push_back(late[x].pop_front());
        void'(late_at[x].pop_front());
      end
    end
    // an occasional resync to where the source stands
    if (src.s < sessions && $urandom_range(999, 0) < 4) begin
      command(0, SES_RESYNC, src.s, next[src.s]);
      resync_at.push_back(f);
    end
  end
  for (int x = 0; x < NumLines; x++) begin
    for (int k = 0; k + 1 < sends[x].size(); k++) begin
      if ($urandom_range(99, 0) < reorder) begin
        send_t swap = sends[x][k];
        sends[x][k]   = sends[x][k+1];
        sends[x][k+1] = swap;
      end
    end
  end
  // place the frames in time; commands go out in order as the lines reach them
  begin
    timed_cmd_t pending_cmds[$] = commands;
    int sent[NumLines];
    commands.delete();
    for (int s = 0; s < sessions; s++) commands.push_back(pending_cmds.pop_front());
    t[0] = sessions + 2;
    t[1] = sessions + 2 + $urandom_range(3, 0);
    sent[0] = 0;
    sent[1] = 0;
    while (sent[0] < sends[0].size() || sent[1] < sends[1].size()) begin
      int x = sent[1] >= sends[1].size() || (sent[0] < sends[0].size() && t[0] <= t[1]) ? 0 : 1;
      send_t s = sends[x][sent[x]];
      int spacing = $urandom_range(99, 0) < 80 ? 4 : $urandom_range(7, 5);
      int tail = $urandom_range(99, 0) < 5 ? (port_timing ? 1 : 0) : $urandom_range(4, 2);
      if (s.count == 1 && tail == 0) tail = 2;
      t[x] = frame(x[0], t[x], s.s, s.first, s.count, s.good, spacing, tail) +
          $urandom_range(gap + 8, gap);
      sent[x]++;
      // a resync goes out once a line has passed the frame it followed
      while (pending_cmds.size() != 0 && resync_at[0] <= s.index) begin
        timed_cmd_t c = pending_cmds.pop_front();
        void'(resync_at.pop_front());
        c.cycle = t[x];
        commands.push_back(c);
      end
      if (period != 0 && ++burst % 6 == 0) begin
        int quiet = (t[0] > t[1] ? t[0] : t[1]) + 3 * int'(period) + 200;
        t[0] = quiet;
        t[1] = quiet + $urandom_range(3, 0);
      end
    end
    foreach (pending_cmds[k]) begin
      pending_cmds[k].cycle = t[0];
      commands.push_back(pending_cmds[k]);
    end
  end
  run(period, cut);
  // at the timing of the ports a record waits on the interlock for one
  // cycle at most (see sc_port_corner)
  if (port_timing && hold_worst > 1)
    fail($sformatf("a record held %0d cycles at port timing", hold_worst));
  finish(name);
endtask

task automatic sc_first_cycle();
  // tokens in the first cycle after reset
  command(0, SES_ENABLE, 0, 10);
  void'(frame(LineA, 0, 0, 10, 2));
  void'(frame(LineB, 0, 0, 10, 2));
  void'(frame(LineA, 20, 0, 12, 2));
  run(0);
  finish("tokens in the first cycle after reset");
endtask

// line B's copy of a failing 8-record frame on line A, d cycles behind it
task automatic sc_park_replay();
  int   t = 10;
  seq_t n = 40000;
  command(0, SES_ENABLE, 1, n);
  // line B's frame still open at line A's verdict: replays pending on line B
  for (int d = 1; d <= 8; d++) begin
    void'(frame(LineA, t, 1, n, 8, 1'b0));
    void'(frame(LineB, t + d, 1, n, 8));
    t += 60;
    n += 8;
  end
  // line B's frame passed before line A's verdict: replays committed
  for (int d = 1; d <= 8; d++) begin
    void'(frame(LineA, t, 1, n, 8, 1'b0, 4, 24 + d));
    void'(frame(LineB, t + d, 1, n, 8));
    t += 80;
    n += 8;
  end
  run(0);
  finish("copies parked and replayed when the first copy fails");
endtask

task automatic sc_fail_pairs();
  int   t = 10;
  seq_t n = 50000;
  command(0, SES_ENABLE, 2, n);
  // both copies fail, line B 1 to 8 cycles behind, then a good resend
  for (int d = 1; d <= 8; d++) begin
    void'(frame(LineA, t, 2, n, 8, 1'b0));
    void'(frame(LineB, t + d, 2, n, 8, 1'b0));
    void'(frame(LineA, t + 60, 2, n, 8));
    t += 120;
    n += 8;
  end
  // only line B's copy fails, after or before line A's verdict
  for (int d = 1; d <= 8; d++) begin
    void'(frame(LineA, t, 2, n, 8, 1'b1, 4, d % 2 != 0 ? 2 : 30));
    void'(frame(LineB, t + d, 2, n, 8, 1'b0));
    t += 80;
    n += 8;
  end
  // replays pending on line B, whose frame then fails as well: the numbers
  // are open again until line A resends them
  for (int d = 1; d <= 4; d++) begin
    void'(frame(LineA, t, 2, n, 4, 1'b0));
    void'(frame(LineB, t + d, 2, n, 4, 1'b0, 4, 10 + d));
    void'(frame(LineA, t + 50, 2, n, 4));
    t += 100;
    n += 4;
  end
  run(0);
  finish("both copies failing, or one");
endtask

task automatic sc_dup_parked();
  int   t = 10;
  seq_t n = 60000;
  command(0, SES_ENABLE, 3, n);
  for (int pass = 0; pass < 2; pass++) begin
    bit a_fails = pass != 0;
    for (int gap = 0; gap < 3; gap++) begin
      // line B sends n twice while line A's copy is pending: the second is a
      // duplicate of the parked copy
      void'(frame(LineA, t, 3, n, 8, !a_fails, 4, 60));
      void'(frame(LineB, t + 2, 3, n, 1, 1'b1, 4, 2));
      void'(frame(LineB, t + 7 + gap, 3, n, 1, 1'b1, 4, 2));
      // a failed copy on line B is discarded, so a later copy parks again
      void'(frame(LineB, t + 14, 3, n + 1, 1, 1'b0, 4, 2));
      void'(frame(LineB, t + 20 + gap, 3, n + 1, 2, 1'b1, 4, 2));
      if (a_fails) void'(frame(LineA, t + 120, 3, n, 8));
      t += 200;
      n += 8;
    end
  end
  run(0);
  finish("line B duplicating a number pending on line A");
endtask

task automatic sc_same_cycle_fail();
  int   t = 10;
  seq_t n = 80000;
  command(0, SES_ENABLE, 4, n);
  for (int k = 0; k < 4; k++) begin
    // line A wins the cycle, so line B's copy parks
    void'(frame(LineA, t, 4, n, 8, k[0]));
    void'(frame(LineB, t, 4, n, 8, k[1]));
    if (k != 3) void'(frame(LineA, t + 60, 4, n, 8));
    t += 120;
    n += 8;
  end
  // one number on both lines in one cycle, filling the last hole
  void'(frame(LineA, t, 4, n + 1, 1));
  void'(frame(LineA, t + 20, 4, n, 1, 1'b0));
  void'(frame(LineB, t + 20, 4, n, 1));
  void'(frame(LineA, t + 40, 4, n + 2, 1));
  run(0);
  finish("same number on both lines in one cycle, with failures");
endtask

task automatic sc_back_to_back();
  int   t = 10;
  seq_t n = 90000;
  command(0, SES_ENABLE, 5, n);
  // failing 8-record frames back to back on both lines, partly the same numbers
  for (int f = 0; f < 6; f++) begin
    void'(frame(LineA, t + 40 * f, 5, n + seq_t'(16 * f), 8, 1'b0, 4, 3));
    void'(frame(
        LineB, t + 40 * f + 2, 5, n + seq_t'(16 * f + 4 * (f % 2 == 0 ? 0 : 1)), 8, 1'b0, 4, 3
    ));
  end
  // then every number again in 1-record frames at full rate
  t += 40 * 6;
  for (int k = 0; k < 96; k++) begin
    int x = k % 2;
    void'(frame(x[0], t + 6 * (k / 2), 5, n + seq_t'(k), 1, 1'b1, 4, 3));
  end
  run(0);
  finish("failing 8-record frames back to back, then 1-record frames at full rate");
endtask

task automatic sc_rollback_at_close();
  int   t = 10;
  seq_t n = 100000;
  command(0, SES_ENABLE, 6, n);
  // the hole at n is filled by line B around a failed verdict on line A of
  // the same session, which has a copy parked on line B
  for (int offset = -3; offset <= 3; offset++) begin
    void'(frame(LineA, t, 6, n + 1, 1));
    void'(frame(LineA, t + 20, 6, n + 2, 2, 1'b0, 4, 13));
    void'(frame(LineB, t + 22, 6, n + 2, 1, 1'b1, 4, 2));
    void'(frame(LineB, t + 35 + offset, 6, n, 1, 1'b1, 4, 2));
    void'(frame(LineA, t + 60, 6, n + 3, 1));
    t += 100;
    n += 4;
  end
  run(0);
  finish("rollback just before a gap closes");
endtask

task automatic sc_gap_wide();
  int t = 10;
  command(0, SES_ENABLE, 7, 200);
  // a hole wider than the window in a failing frame is forgotten
  t = frame(LineA, t, 7, 200, 2) + 10;
  t = frame(LineA, t, 7, 900, 2, 1'b0) + 10;
  void'(frame(LineB, t, 7, 202, 4));
  t = frame(LineA, t, 7, 202, 4) + 10;
  // and in a good frame makes the session stale, with no gap events after
  t = frame(LineA, t, 7, 720, 1) + 10;
  t = frame(LineB, t, 7, 206, 8, 1'b0) + 10;
  t = frame(LineB, t, 7, 206, 8) + 10;
  t = frame(LineA, t, 7, 230, 1) + 10;
  command(t, SES_RESYNC, 7, 1000);
  t = frame(LineA, t + 10, 7, 1001, 1) + 10;
  void'(frame(LineB, t, 7, 1000, 1));
  run(0);
  finish("gap wider than the window");
endtask

task automatic sc_commands_parked();
  int t = 10;
  command(0, SES_ENABLE, 0, 300);
  command(0, SES_ENABLE, 1, 400);
  // resync while line B holds parked copies of line A's pending numbers
  void'(frame(LineA, t, 0, 300, 4, 1'b0, 4, 40));
  void'(frame(LineB, t + 1, 0, 300, 4));
  command(t + 20, SES_RESYNC, 0, 300);
  void'(frame(LineA, t + 80, 0, 300, 4));
  t += 140;
  // disable, and enable on the enabled session
  void'(frame(LineA, t, 0, 304, 4, 1'b0, 4, 40));
  void'(frame(LineB, t + 3, 0, 304, 4, 1'b1, 4, 2));
  command(t + 24, SES_DISABLE, 0);
  command(t + 60, SES_ENABLE, 0, 304);
  void'(frame(LineA, t + 80, 0, 304, 4));
  t += 140;
  void'(frame(LineB, t, 0, 308, 4, 1'b0, 4, 40));
  void'(frame(LineA, t + 2, 0, 308, 4));
  command(t + 22, SES_ENABLE, 0, 308);
  void'(frame(LineB, t + 80, 0, 308, 4));
  t += 140;
  // a command on another session leaves the parked copies in place
  void'(frame(LineA, t, 0, 312, 4, 1'b0, 4, 40));
  void'(frame(LineB, t + 2, 0, 312, 4));
  command(t + 20, SES_RESYNC, 1, 500);
  command(t + 21, SES_DISABLE, 2);
  run(0);
  finish("session commands while copies are parked");
endtask

// the last hole's record waiting in the merge behind other tokens. The early
// release predicts only the first held token, so a record two slots behind
// releases the inhibit one cycle later than one taken on arrival.
task automatic sc_early_waits();
  command(0, SES_ENABLE, 2, 3100);
  command(0, SES_ENABLE, 3, 8100);
  // one slot behind a failed verdict of its own session that reopens nothing
  void'(frame(LineA, 10, 2, 3101, 1));
  void'(frame(LineA, 30, 2, 3102, 1, 1'b0, 4, 10));
  void'(frame(LineB, 40, 2, 3100, 1));
  must_release[42] = 1'b1;
  // two slots behind line A's record and verdict of another session
  void'(frame(LineA, 60, 2, 3103, 1));
  void'(frame(LineA, 80, 3, 8100, 1, 1'b1, 4, 0));
  void'(frame(LineB, 80, 2, 3102, 1));
  must_release[83] = 1'b1;
  // line A's second queued token, behind its own record and verdict
  void'(frame(LineA, 100, 2, 3105, 1));
  void'(frame(LineA, 120, 3, 8101, 1, 1'b1, 4, 0));
  void'(frame(LineA, 121, 2, 3104, 1));
  must_release[123] = 1'b1;
  // two slots behind line A's record, which fills the other session's last hole
  void'(frame(LineA, 140, 3, 8103, 1));
  void'(frame(LineA, 150, 2, 3107, 1));
  void'(frame(LineA, 170, 3, 8102, 1, 1'b1, 4, 0));
  void'(frame(LineB, 170, 2, 3106, 1));
  must_release[173] = 1'b1;
  // two slots behind line A's record of its own session and that frame's
  // failed verdict
  void'(frame(LineA, 190, 2, 3109, 1));
  void'(frame(LineA, 210, 2, 3110, 1, 1'b0, 4, 0));
  void'(frame(LineB, 210, 2, 3108, 1));
  must_release[213] = 1'b1;
  run(0);
  finish("last hole's record waiting behind other tokens");
endtask

// the last hole's record around a loss declaration of its session: the
// declared hole lies below the committed mark, the filled one above it
task automatic sc_declare_ahead();
  for (int offset = 2; offset <= 10; offset++) begin
    command(0, SES_ENABLE, 1, 100);
    void'(frame(LineA, 10, 1, 101, 1));
    void'(frame(LineA, 20, 1, 103, 1));
    void'(frame(LineB, 309 + offset, 1, 102, 8));
    run(300);
    finish($sformatf("last hole's record %0d cycles around a loss declaration", offset));
  end
endtask

// A verdict queued behind replays is sent alone when it meets a record that is
// not accepted, and never as a fill beside it. Line A's duplicates of numbers
// already committed keep record slots busy while line B's verdict waits.
task automatic sc_verdict_beside_duplicate();
  int   t = 10;
  seq_t n = 90000;
  command(0, SES_ENABLE, 5, n);
  void'(frame(LineA, t, 5, n, 8));
  t += 60;
  n += 8;
  for (int spacing = 2; spacing <= 3; spacing++) begin
    for (int d = 1; d <= 8; d++) begin
      int failed_at = frame(LineA, t, 5, n, 8, 1'b0);
      void'(frame(LineB, t + 1, 5, n, 8, 1'b1, 4, 2 + d));
      void'(frame(LineA, failed_at + 1, 5, n - 8, 8, 1'b1, spacing));
      t += 140;
      n += 8;
    end
  end
  run(0);
  finish("verdict behind replays beside a duplicate record");
endtask

// A line's verdict queued behind the other line's rollback and its 8 replays,
// with each next record at the earliest the ports allow: 4 cycles apart on a
// line and 9 cycles after the line's verdict
task automatic sc_replay_backlog();
  int   t = 10;
  seq_t n = 110000;
  command(0, SES_ENABLE, 1, n);
  for (int d = 1; d <= 4; d++) begin
    int verdict_a = frame(LineA, t, 1, n, 8, 1'b0);
    int verdict_b = frame(LineB, t + d, 1, n, 8);
    void'(frame(LineA, verdict_a + 9, 1, n + 8, 8));
    void'(frame(LineB, verdict_b + 9, 1, n + 8, 8));
    t += 120;
    n += 16;
  end
  run(0);
  finish("verdict behind the other line's 8 replays at port spacing");
endtask

// Line A's failed verdict replays line B's copies from a passed frame and
// from an open one. The committed replays raise H to 709 with 699 to 707
// unseen, and the timer declares those 9 lost. The open copies above H and
// the copies discarded earlier must not be counted against the holes.
task automatic sc_raised_mark_hole();
  int lost_seen = 0;
  command(0, SES_ENABLE, 6, 699);
  // eight copies parked on line B, discarded with their failed frame
  void'(frame(LineA, 10, 6, 700, 8, 1'b0, 4, 40));
  void'(frame(LineB, 12, 6, 700, 8, 1'b0));
  // two copies whose frame passes, two in line B's open frame
  void'(frame(LineA, 100, 6, 706, 8, 1'b0, 4, 40));
  void'(frame(LineB, 110, 6, 708, 2));
  void'(frame(LineB, 118, 6, 710, 2, 1'b1, 4, 60));
  run(100);
  foreach (seen_events[k]) begin
    if (seen_events[k].w0[31:24] == EVT_LOST) begin
      seq_t first = {seen_events[k].w2, seen_events[k].w1};
      if (first != 699 || seen_events[k].w3 != 9)
        fail($sformatf("loss event: first %0d count %0d, expected 699 count 9", first,
                       seen_events[k].w3));
      lost_seen++;
    end
  end
  if (lost_seen != 1) fail($sformatf("%0d loss events, expected 1", lost_seen));
  finish("hole below a mark raised by committed replays");
endtask

// A line's verdict queued behind the other line's rollback and its 8
// replays, with that line's next records 1 to 8 cycles after its verdict,
// closer than the ports allow. The interlock holds those records until the
// verdict has left; the model checks the order, and that every record and
// replay comes out.
task automatic sc_hold_engages();
  int   t = 10;
  seq_t n = 120000;
  int   fills_before = fills_seen;
  int   accepted = 0;
  int   replayed = 0;
  command(0, SES_ENABLE, 2, n);
  for (int first = 0; first < NumLines; first++) begin
    for (int d = 1; d <= 2; d++) begin
      for (int g = 1; g <= 8; g++) begin
        bit x = first[0];
        // Line B's last copy 2 cycles behind line A meets line A's verdict,
        // which goes first on the tie, so that copy is accepted and the
        // other 7 are replayed. Otherwise all 8 are parked and replayed.
        int late = first == 0 && d == 2 ? 1 : 0;
        int verdict_x = frame(x, t, 2, n, 8, 1'b0);
        int verdict_y = frame(!x, t + d, 2, n, 8);
        accepted += 24 + late;
        replayed += 8 - late;
        void'(frame(x, verdict_x + 9, 2, n + 8, 8));
        void'(frame(!x, verdict_y + g, 2, n + 16, 8));
        t += 120;
        n += 24;
      end
    end
  end
  run(0);
  if (hold_engaged == 0) fail("the interlock never held a record");
  if (fills_seen - fills_before != strobes[CNT_WIN_ACCEPTED])
    fail($sformatf("%0d live fills out, expected %0d", fills_seen - fills_before,
                   strobes[CNT_WIN_ACCEPTED]));
  if (strobes[CNT_WIN_ACCEPTED] != accepted)
    fail($sformatf("%0d records accepted, expected %0d", strobes[CNT_WIN_ACCEPTED], accepted));
  if (strobes[CNT_WIN_REPLAYED] != replayed)
    fail($sformatf("%0d replays, expected %0d", strobes[CNT_WIN_REPLAYED], replayed));
  finish("records held behind their line's verdict, next records 1 to 8 cycles after it");
endtask

// The corner of the ports' timing in which the interlock engages. Line B's
// frame fails with 8 copies parked on line A, line A's copy trails it by k
// cycles and its last record meets line B's verdict, which waits a slot. Line
// A's verdict, one cycle after its last record, waits a slot behind it, and
// line B's next record, 9 cycles after its verdict, takes the slot of the
// last replay. Line A's next record, 9 cycles after its verdict, reaches the
// merge one slot before that verdict has left, and waits one cycle.
task automatic sc_port_corner();
  int   t = 10;
  seq_t n = 130000;
  command(0, SES_ENABLE, 3, n);
  for (int k = 1; k <= 4; k++) begin
    int verdict_b = frame(LineB, t, 3, n, 8, 1'b0, 4, k);
    int verdict_a = frame(LineA, t + k, 3, n, 8, 1'b1, 4, 1);
    void'(frame(LineB, verdict_b + 9, 3, n + 8, 8));
    void'(frame(LineA, verdict_a + 9, 3, n + 16, 8));
    t += 120;
    n += 24;
  end
  run(0);
  if (hold_worst > 1) fail($sformatf("a record held %0d cycles at port timing", hold_worst));
  finish("verdict two slots behind 8 replays at the ports' timing");
endtask

task automatic run_all();
  sc_in_order();
  sc_commands();
  if (LineBEnable) begin
    sc_loss_covered();
    sc_same_cycle();
    sc_reorder();
    sc_failures();
    sc_span();
    sc_beyond_failed();
    sc_gap_timer();
    sc_timer_mark();
    sc_timer_edges();
    sc_early_release();
    sc_early_waits();
    sc_declare_ahead();
    sc_park_replay();
    sc_fail_pairs();
    sc_dup_parked();
    sc_same_cycle_fail();
    sc_back_to_back();
    sc_rollback_at_close();
    sc_gap_wide();
    sc_commands_parked();
    sc_verdict_beside_duplicate();
    sc_replay_backlog();
    sc_raised_mark_hole();
  end
  sc_random("random, both lines", 400, 4, 5, 4, 6, 6, 0, 1'b1);
  sc_random("random, reset in mid-traffic", 200, 3, 5, 4, 6, 6, 0, 1'b1, 700);
  sc_first_cycle();
  sc_random("random with the gap timer", 240, 4, 8, 3, 5, 5, 300, 1'b0);
  sc_random("random, heavy loss and failures", 300, 2, 20, 10, 15, 20, 0, 1'b1);
  // after the scenarios above, so that their random streams stay those of
  // the bench before the interlock for the same seed
  if (LineBEnable) begin
    sc_hold_engages();
    sc_port_corner();
  end
  sc_random("random at port timing", 400, 2, 15, 5, 10, 25, 0, 1'b1, 0, 9, 1'b1);
endtask
