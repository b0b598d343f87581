module tb #(
    parameter bit LineBEnable = 1'b1
);
  import btw_pkg::*;
  import seq_win_tb_pkg::*;

  typedef struct {
    int           cycle;
    btw_ses_cmd_t cmd;
  } timed_cmd_t;

  localparam int VerdictWait = 8;
  // longest wait of a record on the interlock, in cycles, at the ports'
  // record rate with any gap from a verdict to its line's next record: 8
  // replays ahead of the verdict, up to 3 of their slots taken by the other
  // line's records, and the verdict's own slot
  localparam int HoldBound = 12;

  logic                          clk;
  logic                          rst_n;
  logic [GapTimerWidth-1:0]      gap_timer;
  logic                          gap_inhibit;
  logic [  NumSessions-1:0][1:0] session_state;
  logic [  WinCounters-1:0]      cnt_inc;

  btw_rec_if rec_a ();
  btw_rec_if rec_b ();
  btw_ses_if ses ();
  btw_lkp_if lkp ();
  btw_win_if fill ();
  btw_evt_if evt ();

  always #5 clk = ~clk;

  btw_seq_win #(
      .LineBEnable(LineBEnable)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_a        (rec_a),
      .rec_b        (rec_b),
      .ses          (ses),
      .gap_timer    (gap_timer),
      .lkp          (lkp),
      .fill         (fill),
      .gap_inhibit  (gap_inhibit),
      .session_state(session_state),
      .evt          (evt),
      .cnt_inc      (cnt_inc)
  );

  // the option table is not part of this bench
  assign lkp.rsp_valid = 1'b0;
  assign lkp.rsp = '0;

  // stimulus, by cycle after reset
  btw_rec_tok_t                   rec_at          [   NumLines]         [int];
  btw_verdict_e                   vrd_at          [   NumLines]         [int];
  timed_cmd_t                     commands        [          $];
  btw_rec_tok_t                   record_of       [NumSessions]         [seq_t];
  bit                             must_release    [int];
  btw_event_t                     seen_events     [          $];

  win_model                       model;
  int                             cycle;
  int                             errors;
  int                             scenario_errors;
  int                             checks;
  int                             passed;
  int                             failed;
  int                             releases;
  int                             release_worst;
  int                             release_slow;
  int                             beyond_reach;
  int                             fills_seen;
  string                          failed_names    [          $];
  int                             strobes         [WinCounters];
  int                             kinds           [bit           [7:0]];
  int                             rollbacks;
  int                             early;
  int                             replays_seen;
  int                             low_since;
  bit                             dropped_early;
  int                             ordered_out;
  bit            [OptIdWidth-1:0] replay_lookups  [int];
  btw_win_item_t                  got;
  int                             held_run        [   NumLines];
  int                             hold_engaged;
  int                             hold_cycles;
  int                             hold_worst;
  int                             queue_worst;
  int                             total_holds;
  int                             total_hold_worst;
  int                             total_queue_worst;

  function automatic void fail(string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // records of one session and number are the same on both lines
  function automatic btw_rec_tok_t record(int s, seq_t n);
    btw_rec_tok_t r;
    int pick;
    if (record_of[s].exists(n)) return record_of[s][n];
    r.slot = 3'(s);
    r.seq = n;
    pick = $urandom_range(0, 99);
    r.opt_id_raw = pick < 3 ? $urandom_range(32'hFFFF_FFFF, NumOptions) :
        $urandom_range(NumOptions - 1, 0);
    pick = $urandom_range(0, 99);
    r.side_raw = pick < 3 ? 8'($urandom_range(255, 2)) : 8'($urandom_range(1, 0));
    pick = $urandom_range(0, 99);
    if (pick < 2) r.qty_raw = 0;
    else if (pick < 4) r.qty_raw = $urandom_range(32'hFFFF_FFFF, QtyMax + 1);
    else r.qty_raw = $urandom_range(QtyMax, 1);
    record_of[s][n] = r;
    return r;
  endfunction

  function automatic void put_rec(bit line, int at, btw_rec_tok_t r);
    if (rec_at[line].exists(at)) $fatal(1, "bench: two records on line %0d in cycle %0d", line, at);
    rec_at[line][at] = r;
  endfunction

  function automatic void put_vrd(bit line, int at, btw_verdict_e v);
    if (vrd_at[line].exists(at))
      $fatal(1, "bench: two verdicts on line %0d in cycle %0d", line, at);
    vrd_at[line][at] = v;
  endfunction

  // one frame, with a record every spacing cycles and the verdict tail
  // cycles after the last one (0 for a frame cut short), returning the
  // verdict's cycle
  function automatic int frame(bit line, int at, int s, seq_t first, int count, bit good = 1'b1,
                               int spacing = 4, int tail = 2);
    for (int k = 0; k < count; k++) put_rec(line, at + k * spacing, record(s, first + seq_t'(k)));
    put_vrd(line, at + (count - 1) * spacing + tail, good ? VRD_OK : btw_verdict_e'($urandom_range(
            3, 1)));
    return at + (count - 1) * spacing + tail;
  endfunction

  function automatic void command(int at, btw_ses_kind_e kind, int s, seq_t first = '0);
    timed_cmd_t c;
    c.cycle = at;
    c.cmd.kind = kind;
    c.cmd.slot = 3'(s);
    c.cmd.first_seq = first;
    commands.push_back(c);
  endfunction

  function automatic void clear_stimulus();
    for (int x = 0; x < NumLines; x++) begin
      rec_at[x].delete();
      vrd_at[x].delete();
    end
    commands.delete();
    must_release.delete();
    seen_events.delete();
    for (int s = 0; s < NumSessions; s++) record_of[s].delete();
  endfunction

  function automatic int last_cycle();
    int last = 0;
    int c;
    for (int x = 0; x < NumLines; x++) begin
      if (rec_at[x].last(c) != 0 && c > last) last = c;
      if (vrd_at[x].last(c) != 0 && c > last) last = c;
    end
    return last;
  endfunction

  function automatic bit stimulus_left(int from);
    return commands.size() != 0 || last_cycle() >= from;
  endfunction

  task automatic drive(int c);
    rec_a.rec_valid = rec_at[LineA].exists(c);
    rec_a.rec = rec_at[LineA].exists(c) ? rec_at[LineA][c] : '0;
    rec_a.vrd_valid = vrd_at[LineA].exists(c);
    rec_a.vrd = vrd_at[LineA].exists(c) ? vrd_at[LineA][c] : VRD_OK;
    rec_b.rec_valid = rec_at[LineB].exists(c);
    rec_b.rec = rec_at[LineB].exists(c) ? rec_at[LineB][c] : '0;
    rec_b.vrd_valid = vrd_at[LineB].exists(c);
    rec_b.vrd = vrd_at[LineB].exists(c) ? vrd_at[LineB][c] : VRD_OK;
    ses.valid = commands.size() != 0 && commands[0].cycle <= c;
    ses.cmd = commands.size() != 0 ? commands[0].cmd : '0;
  endtask

  function automatic void arrivals(int c, output token_t tokens[$]);
    tokens.delete();
    for (int x = 0; x < NumLines; x++) begin
      token_t t;
      if (x == int'(LineB) && !LineBEnable) continue;
      t.line = x;
      if (rec_at[x].exists(c)) begin
        t.is_vrd = 1'b0;
        t.rec = rec_at[x][c];
        tokens.push_back(t);
      end
      if (vrd_at[x].exists(c)) begin
        t.is_vrd = 1'b1;
        t.rec = '0;
        t.vrd = vrd_at[x][c];
        tokens.push_back(t);
      end
    end
  endfunction

  // the verdict at the head of the ordered queue, alone or with a fill
  function automatic void take_verdict(int c, btw_win_kind_e kind, logic line);
    timed_item_t want;
    if (model.ordered.size() == 0 || model.ordered[0].item.replay) begin
      fail($sformatf(
           "unexpected verdict of line %0d (kind %0d)%s",
           line,
           kind,
           model.ordered.size() != 0 ? " ahead of a replay decided before it" : ""
           ));
      return;
    end
    want = model.ordered.pop_front();
    if (want.item.kind != kind || want.item.line != line)
      fail($sformatf(
           "verdict of line %0d kind %0d, expected line %0d kind %0d",
           line,
           kind,
           want.item.line,
           want.item.kind
           ));
    if (c < want.cycle + 2) fail("verdict item ahead of its decision");
    ordered_out = c;
  endfunction

  // a replay matches one of the replays at the head of the ordered queue;
  // replays of one rollback may leave in any order
  function automatic void check_replay(int c);
    int found = -1;
    replays_seen++;
    for (int k = 0; k < model.ordered.size() && model.ordered[k].item.replay; k++) begin
      if (model.ordered[k].item.seq == got.seq && model.ordered[k].item.slot == got.slot) found = k;
    end
    if (found < 0) begin
      fail($sformatf("unexpected replay of %0d on line %0d", got.seq, got.line));
      return;
    end
    if (got !== model.ordered[found].item)
      fail($sformatf("replay item %p, expected %p", got, model.ordered[found].item));
    if (c < model.ordered[found].cycle + 2) fail("replay ahead of its rollback");
    if (got.reject == REJ_NONE && !replay_lookups.exists(c - OptLookupLatency)) begin
      fail($sformatf("no lookup %0d cycles ahead of the replay of %0d", OptLookupLatency, got.seq));
    end else if (replay_lookups.exists(
            c - OptLookupLatency
        ) && replay_lookups[c-OptLookupLatency] !== got.opt_id) begin
      fail($sformatf(
           "replay of %0d looked up option %0d, expected %0d",
           got.seq,
           replay_lookups[c-OptLookupLatency],
           got.opt_id
           ));
    end
    replay_lookups.delete(c - OptLookupLatency);
    model.ordered.delete(found);
    ordered_out = c;
  endfunction

  // one cycle: compare the outputs, apply the merge slot, choose the next
  function automatic void step_model(int c);
    token_t tokens[$];
    bit ready;
    bit [NumSessions-1:0] request;
    bit [WinCounters-1:0] want_count;
    bit want_lookup;
    bit [NumLines-1:0] hold;
    bit [NumLines-1:0] held_now;

    // lookups, one per record in the merge slot; a replay looks up in a cycle
    // without one, OptLookupLatency cycles ahead of its item
    checks++;
    want_lookup = model.step.kind == STEP_RECORD;
    if (want_lookup && lkp.req_valid !== 1'b1) begin
      fail("no lookup for the record in the merge slot");
    end else if (want_lookup && lkp.req_opt_id !== OptIdWidth'(model.step.tok.rec.opt_id_raw)) begin
      fail("lookup option id");
    end else if (!want_lookup && lkp.req_valid === 1'b1) begin
      replay_lookups[c] = lkp.req_opt_id;
    end else if (!want_lookup && lkp.req_valid !== 1'b0) begin
      fail($sformatf("lookup valid %b", lkp.req_valid));
    end
    if (replay_lookups.exists(c - OptLookupLatency - 1)) begin
      fail($sformatf(
           "lookup of option %0d in cycle %0d without a record or a replay",
           replay_lookups[c-OptLookupLatency-1],
           c - OptLookupLatency - 1
           ));
      replay_lookups.delete(c - OptLookupLatency - 1);
    end

    // live fills at their fixed cycle, verdict items in order; a verdict may
    // travel with a fill and is then applied ahead of it
    checks++;
    got = fill.item;
    if (fill.valid === 1'b1 && got.kind == WIN_FILL && got.verdict_valid) begin
      take_verdict(c, got.verdict_good ? WIN_COMMIT : WIN_ROLLBACK, got.verdict_line);
    end
    got.verdict_valid = 1'b0;
    got.verdict_good  = 1'b0;
    got.verdict_line  = 1'b0;
    if (model.fills.exists(c)) begin
      if (!fill.valid || got !== model.fills[c].item) begin
        fail($sformatf(
             "fill of %0d: got valid %0b item %p, expected %p",
             model.fills[c].item.seq,
             fill.valid,
             got,
             model.fills[c].item
             ));
      end
      // a line's verdict items reach the positions ahead of the fills of its
      // later records
      foreach (model.ordered[k]) begin
        if (!model.ordered[k].item.replay && model.ordered[k].item.line == model.fills[c].item.line &&
            model.ordered[k].cycle < model.fills[c].cycle - 2) begin
          fail($sformatf(
               "fill of %0d on line %0d overtakes its line's verdict decided before it",
               model.fills[c].item.seq,
               model.fills[c].item.line
               ));
          break;
        end
      end
      fills_seen++;
      model.fills.delete(c);
    end else if (fill.valid && got.kind == WIN_FILL && !got.replay) begin
      fail($sformatf("unexpected fill of %0d", got.seq));
    end else if (fill.valid && got.kind == WIN_FILL) begin
      check_replay(c);
    end else if (fill.valid) begin
      if (model.ordered.size() != 0 && !model.ordered[0].item.replay && got !== model.ordered[0].item)
        fail($sformatf("verdict item %p, expected %p", got, model.ordered[0].item));
      take_verdict(c, got.kind, got.line);
    end
    if (model.ordered.size() != 0 && c > VerdictWait + (model.ordered[0].cycle + 2 > ordered_out ?
                                                       model.ordered[0].cycle + 2 : ordered_out))
        begin
      fail($sformatf("%s item held too long", model.ordered[0].item.replay ? "replay" : "verdict"));
      void'(model.ordered.pop_front());
    end

    // counter strobes one cycle after the decision
    checks++;
    // replays are counted as they are sent, so only their total is compared
    want_count = model.counters.exists(c) ? model.counters[c] : '0;
    want_count[CNT_WIN_REPLAYED] = cnt_inc[CNT_WIN_REPLAYED];
    if (cnt_inc !== want_count) fail($sformatf("counters %b, expected %b", cnt_inc, want_count));
    model.counters.delete(c);

    // session states
    checks++;
    if (model.states.exists(c) && session_state !== model.states[c]) begin
      fail($sformatf("session states %h, expected %h", session_state, model.states[c]));
    end
    model.states.delete(c);

    // events in decision order
    if (evt.valid) begin
      checks++;
      seen_events.push_back(evt.event_data);
      if (model.events.size() == 0) begin
        fail($sformatf("unexpected event %h", evt.event_data));
      end else begin
        btw_event_t want = model.events.pop_front();
        if (evt.event_data !== want) fail($sformatf("event %h, expected %h", evt.event_data, want));
      end
    end

    // coverage of the scenario
    for (int k = 0; k < WinCounters; k++) strobes[k] += cnt_inc[k];
    if (evt.valid) kinds[evt.event_data.w0[31:24]]++;
    if (fill.valid && fill.item.kind == WIN_ROLLBACK) rollbacks++;
    if (!gap_inhibit && model.reason[c-1]) early++;

    // the merge slot
    request = model.requests();
    if (gap_inhibit === 1'b1) low_since = -1;
    else if (low_since < 0) low_since = c;
    model.apply(c, gap_inhibit, low_since);

    // hedge inhibit: down when nothing holds it, up while a reason outlasts
    // the op in the merge slot
    checks++;
    if (!model.reason[c-1] && gap_inhibit !== 1'b0) fail("inhibit without a reason");
    // the inhibit may drop one cycle ahead of the record that clears the last
    // reason, when that record waits in a line queue
    if (dropped_early && !(model.step.kind == STEP_RECORD && !model.reason[c]))
      fail("inhibit dropped early");
    dropped_early = 1'b0;
    if (model.reason[c-1] && model.reason[c] && gap_inhibit !== 1'b1) dropped_early = 1'b1;
    if (must_release.exists(c) && gap_inhibit !== 1'b0) fail("inhibit not released in time");
    model.reason.delete(c - 1);

    // The verdict-order interlock. The model does not time the deferred
    // items, so it takes the hold as the merge's choice and checks that it
    // is due: a record waits only while a verdict of its line, decided
    // before it, has not reached the output, and not for longer than a
    // bound. The order and the fills that follow are the model's own.
    hold = u_dut.record_hold;
    arrivals(c, tokens);
    for (int x = 0; x < NumLines; x++) begin
      bit due = 1'b0;
      bit record_first = 1'b0;
      bit any = 1'b0;
      // the line's first token, waiting or arriving in this cycle
      if (model.queue[x].size() != 0) begin
        any = 1'b1;
        record_first = !model.queue[x][0].is_vrd;
      end else begin
        foreach (tokens[k]) begin
          if (!any && tokens[k].line == x) begin
            any = 1'b1;
            record_first = !tokens[k].is_vrd;
          end
        end
      end
      foreach (model.ordered[k]) begin
        if (!model.ordered[k].item.replay && model.ordered[k].item.line == x[0]) due = 1'b1;
      end
      if (hold[x] !== 1'b0 && hold[x] !== 1'b1) fail($sformatf("line %0d hold unknown", x));
      held_now[x] = hold[x] && any && record_first;
      if (held_now[x] && !due) fail($sformatf("line %0d record held with no verdict due", x));
      if (held_now[x]) begin
        if (held_run[x] == 0) hold_engaged++;
        held_run[x]++;
        hold_cycles++;
        if (held_run[x] > hold_worst) hold_worst = held_run[x];
        if (held_run[x] > HoldBound) begin
          fail($sformatf("line %0d record held for more than %0d cycles", x, HoldBound));
          held_run[x] = 0;
        end
      end else begin
        held_run[x] = 0;
      end
    end

    model.step = model.merge(c, tokens, ses.valid, ses.cmd, request, ready, hold);
    for (int x = 0; x < NumLines; x++) begin
      if (model.queue[x].size() > queue_worst) queue_worst = model.queue[x].size();
      if (model.queue[x].size() > btw_win_pkg::LineQueueDepth) begin
        fail($sformatf("line %0d holds %0d tokens in the merge", x, model.queue[x].size()));
      end
    end
    checks++;
    if (ses.ready !== ready)
      fail($sformatf("session command ready %0b, expected %0b", ses.ready, ready));
  endfunction

  // runs from reset; a cut ends the scenario there, in mid-traffic
  task automatic run(longint period, int cut = 0);
    int last;
    model = new(period);
    replays_seen = 0;
    held_run = '{default: 0};
    low_since = -1;
    dropped_early = 1'b0;
    ordered_out = 0;
    replay_lookups.delete();
    gap_timer = GapTimerWidth'(period);
    rst_n = 1'b0;
    drive(-100);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last  = last_cycle();
    foreach (commands[k]) if (commands[k].cycle > last) last = commands[k].cycle;
    cycle = 0;
    forever begin
      drive(cycle);
      #1;
      step_model(cycle);
      if (ses.valid && ses.ready) void'(commands.pop_front());
      @(negedge clk);
      cycle++;
      if (cut != 0 && cycle == cut) break;
      if (cycle > last + 200 && model.fills.size() == 0 && model.ordered.size() == 0 &&
          model.events.size() == 0 && !stimulus_left(
              cycle
          ) && model.step.kind == STEP_IDLE && model.queue[0].size() == 0 &&
              model.queue[1].size() == 0 && model.requests() == '0 && model.timers_idle()) begin
        break;
      end
      if (cycle > last + 100000) begin
        fail("scenario did not drain");
        break;
      end
    end
    if (cut == 0 && (model.events.size() != 0 || model.ordered.size() != 0))
      fail("outputs left over");
    if (cut == 0 && strobes[CNT_WIN_REPLAYED] != model.replays)
      fail($sformatf("%0d replays counted, expected %0d", strobes[CNT_WIN_REPLAYED], model.replays
           ));
    if (cut == 0 && replays_seen != model.replays)
      fail($sformatf("%0d replays sent, expected %0d", replays_seen, model.replays));
    errors += model.errors;
    releases += model.releases;
    release_slow += model.release_slow;
    beyond_reach += model.beyond_reach;
    if (model.release_worst > release_worst) release_worst = model.release_worst;
  endtask

  // after the scenario's own checks
  task automatic finish(string name);
    if (errors == scenario_errors) begin
      passed++;
      $display("PASS %s (%0d cycles, last-hole releases %0d, worst %0d)", name, cycle,
               model.releases, model.release_worst);
      $display(
          "  accepted %0d duplicate %0d parked %0d replayed %0d lost %0d stale %0d disabled %0d",
          strobes[CNT_WIN_ACCEPTED], strobes[CNT_WIN_DUPLICATE], strobes[CNT_WIN_PARKED],
          strobes[CNT_WIN_REPLAYED], strobes[CNT_WIN_LOST], strobes[CNT_WIN_STALE],
          strobes[CNT_WIN_DISABLED]);
      $display("  rollbacks %0d, early releases %0d, events %p", rollbacks, early, kinds);
      $display("  interlock: %0d holds, %0d cycles, longest %0d; line queue at most %0d",
               hold_engaged, hold_cycles, hold_worst, queue_worst);
    end else begin
      failed++;
      failed_names.push_back(name);
      $display("FAIL %s", name);
    end
    scenario_errors = errors;
    total_holds += hold_engaged;
    if (hold_worst > total_hold_worst) total_hold_worst = hold_worst;
    if (queue_worst > total_queue_worst) total_queue_worst = queue_worst;
    hold_engaged = 0;
    hold_cycles = 0;
    hold_worst = 0;
    queue_worst = 0;
    strobes = '{default: 0};
    kinds.delete();
    rollbacks = 0;
    early = 0;
    clear_stimulus();
  endtask

  `include "seq_win_scenarios.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    rec_a.rec_valid = 1'b0;
    rec_b.rec_valid = 1'b0;
    rec_a.vrd_valid = 1'b0;
    rec_b.vrd_valid = 1'b0;
    ses.valid = 1'b0;
    gap_timer = '0;
    run_all();
    $display("checks %0d, fills %0d, last-hole releases %0d (worst %0d cycles, %0d over 2)",
             checks, fills_seen, releases, release_worst, release_slow);
    $display("last-hole records behind more than two merge slots, not checked: %0d", beyond_reach);
    $display("interlock holds %0d (longest %0d cycles), line queue at most %0d of %0d",
             total_holds, total_hold_worst, total_queue_worst, btw_win_pkg::LineQueueDepth);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failed: %p", failed_names);
    $finish;
  end

endmodule
