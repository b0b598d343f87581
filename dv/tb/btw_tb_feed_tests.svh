typedef struct {
  longint unsigned first;
  bit              vlan;
  bit              lost_a;
  bit              lost_b;
  btw_tb_record_t  records[$];
} btw_tb_datagram_t;

class btw_tb_feed_tests extends btw_tb_tests;
  // background host traffic of the stress test
  bit          host_stop;
  bit          pop_wanted;
  int          host_writes;
  int          host_events;
  int unsigned events_peak;
  int unsigned hot_options [$];
  int          hot_und;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  // frames and their timing

  function btw_tb_frame records_frame(int line, longint unsigned first, int count, int opt,
                                      int side, int qty);
    btw_tb_record_t records[$];
    for (int r = 0; r < count; r++) records.push_back('{opt: opt, side: side, qty: qty + r});
    return feed_frame(line, first, records);
  endfunction

  function int last_beat(btw_tb_frame f);
    return (f.data.size() - 1) / 8;
  endfunction

  // a failed copy whose records are all issued, or one cut or stretched by the given kind
  function btw_tb_frame failing(btw_tb_frame good, int kind);
    btw_tb_frame bad = good.copy();
    case (kind % 4)
      0: bad.mac_error = 1'b1;
      1: bad.corrupt_payload();
      2: bad.truncate(1 + kind % 20);
      default: bad.extend(1 + kind % 9);
    endcase
    bad.name = $sformatf("%s_failed%0d", good.name, kind % 4);
    return bad;
  endfunction

  task wait_lines_idle();
    while (!env.mac[0].idle() || !env.mac[1].idle()) @(posedge env.ctl.clk);
  endtask

  // both frames start at the same falling edge plus their own idle cycles
  task send_pair(btw_tb_frame a, int idle_a, btw_tb_frame b, int idle_b);
    wait_lines_idle();
    a.idle_before = idle_a;
    b.idle_before = idle_b;
    env.send(0, a);
    if (env.line_b) env.send(1, b);
  endtask

  task setup_long_message();
    env.wait_init();
    env.configure_lines();
    env.configure_template(128, 0);
    directed_tables();
  endtask

  task counter_read(int index, output int unsigned value);
    env.reg_read(BTW_COUNTER0 + 4 * index, value);
  endtask

  // failed 8-record frames on line A while their hedge is on the egress, with a line B fill
  // of the same underlying passing through the multiplier as the rollback runs

  task test_late_fail();
    longint unsigned seq = 2000;
    setup_long_message();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;

    for (int offset = -6; offset <= 25; offset++) begin
      int kind = offset + 6;
      int aborts = env.aborts;
      btw_tb_frame good_a = records_frame(0, seq, 8, 7, 0, 10);
      btw_tb_frame bad_a = failing(good_a, kind);
      btw_tb_frame fill_b = single(1, seq + 8, kind % 2 ? 9 : 7, kind % 3 == 0, 8 + kind);
      int b_start = last_beat(bad_a) - 8 + offset;

      send_pair(bad_a, 0, fill_b, b_start > 0 ? b_start : 0);
      env.send(0, good_a);
      env.wait_quiet();
      env.check_state();
      env.check(env.aborts > aborts, $sformatf(
                "offset %0d: the hedge on the egress was aborted by the failed frame (%0d aborts)",
                offset,
                env.aborts - aborts
                ));
      seq += env.line_b ? 9 : 8;
    end
    env.check(env.commits > 0, $sformatf("%0d hedges committed", env.commits));
  endtask

  // both copies of 8 numbers fail, line B's 1 to 8 cycles after line A's, or line B's passes

  task test_both_fail();
    longint unsigned seq = 3000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 70;

    for (int b_passes = 0; b_passes < 2; b_passes++) begin
      for (int delay = 1; delay <= 8; delay++) begin
        int unsigned parked_before;
        int unsigned replayed_before;
        int unsigned parked;
        int unsigned replayed;
        int unsigned want;
        string outcome = b_passes ? "passes" : "fails";
        btw_tb_frame good_a = records_frame(
            0, seq, 8, delay % 2 ? 7 : 9, delay % 3 == 0, 3 * delay
        );
        btw_tb_frame good_b = records_frame(
            1, seq, 8, delay % 2 ? 7 : 9, delay % 3 == 0, 3 * delay
        );
        counter_read(BTW_CNT_WIN_PARKED, parked_before);
        counter_read(BTW_CNT_WIN_REPLAYED, replayed_before);

        send_pair(failing(good_a, 4 * delay), 0, b_passes ? good_b : failing(good_b, 4 * delay + 1),
                  delay);
        if (!b_passes) env.send(0, good_a);
        env.wait_quiet();
        env.check_state();

        // line A's verdict reaches the merge 3 cycles after its last record and 7 after the
        // one before, so line B's copies of those two park only while less than 3 and 7
        // cycles behind; later they find line A's frame closed and are accepted
        counter_read(BTW_CNT_WIN_PARKED, parked);
        counter_read(BTW_CNT_WIN_REPLAYED, replayed);
        want = 8 - (delay > 2) - (delay > 6);
        env.check(parked - parked_before == want && replayed - replayed_before == want, $sformatf(
                  "line B %0d cycles behind, %0s: %0d parked and %0d replayed, expected %0d and %0d",
                  delay,
                  outcome,
                  parked - parked_before,
                  replayed - replayed_before,
                  want,
                  want
                  ));
        seq += 8;
      end
    end
  endtask

  // line B delivers the same number twice while line A's copy is pending

  task test_dup_b();
    longint unsigned seq = 4000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();

    for (int a_fails = 0; a_fails < 2; a_fails++) begin
      for (int gap = 0; gap < 3; gap++) begin
        int unsigned earlier[4];
        int unsigned after[4];
        string outcome = a_fails ? "fails" : "passes";
        int names[4] = '{
            BTW_CNT_WIN_PARKED,
            BTW_CNT_WIN_DUPLICATE,
            BTW_CNT_WIN_REPLAYED,
            BTW_CNT_WIN_ACCEPTED
        };
        btw_tb_frame good_a = records_frame(0, seq, 8, 7, 0, 5 + gap);
        btw_tb_frame copy_b = single(1, seq, 7, 0, 5 + gap);
        btw_tb_frame again_b = copy_b.copy();
        foreach (names[i]) counter_read(names[i], earlier[i]);

        again_b.idle_before = gap;
        send_pair(a_fails ? failing(good_a, 0) : good_a, 0, copy_b, 2);
        env.send(1, again_b);
        if (a_fails) env.send(0, good_a);
        env.wait_quiet();
        env.check_state();

        foreach (names[i]) counter_read(names[i], after[i]);
        env.check(after[0] - earlier[0] == 1, $sformatf(
                  "one of line B's two copies is parked (%0d)", after[0] - earlier[0]));
        env.check(after[2] - earlier[2] == a_fails, $sformatf(
                  "line A %0s: %0d replays, expected %0d", outcome, after[2] - earlier[2], a_fails
                  ));
        env.check(after[3] - earlier[3] == (a_fails ? 15 : 8), $sformatf(
                  "numbers accepted once each (%0d)", after[3] - earlier[3]));
        seq += 8;
      end
    end
  endtask

  // failing 8-record frames back to back on both lines, then 1-record frames at full rate

  task test_backtoback();
    longint unsigned seq = 5000;
    int blocks = env.line_b ? 8 : 6;
    int failed_fills = 0;
    int unsigned undone_before;
    int unsigned undone;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;
    counter_read(BTW_CNT_PIPE_UNDONE, undone_before);

    for (int round = 0; round < 2; round++) begin
      wait_lines_idle();
      for (int block = 0; block < blocks; block++) begin
        int line = env.line_b ? block % 2 : 0;
        btw_tb_frame f = records_frame(
            line, seq + 8 * block, 8, block % 3 == 2 ? 9 : 7, block % 2, 20 + block
        );
        env.send(line, failing(f, 4 * block + block % 2));
        failed_fills += 8;
      end
      for (int n = 0; n < 8 * blocks; n++) begin
        int line = env.line_b ? (n >= 4 * blocks) : 0;
        int block = n / 8;
        env.send(line, single(line, seq + n, block % 3 == 2 ? 9 : 7, block % 2, 20 + block + n % 8
                 ));
      end
      env.wait_quiet();
      env.check_state();
      seq += 8 * blocks;
    end
    counter_read(BTW_CNT_PIPE_UNDONE, undone);
    env.check(undone - undone_before == failed_fills, $sformatf(
              "%0d undo ops, expected one per fill of a failed frame (%0d)",
              undone - undone_before,
              failed_fills
              ));
  endtask

  // stress: both lines at full rate on one underlying, egress backpressure, busy host

  task stress_tables(ref int unsigned opt_list[$]);
    int und_list[$];
    int result;
    for (int i = 0; i < 6; i++) begin
      int und = 40 + 97 * i;
      int lot = env.rng.range(1, 50);
      env.lot_write(und, lot, BTW_ROUND_NEAREST, lot / 2 + 1 + env.rng.range(0, lot), 40,
                    32'h7FFF_FFFF, result);
      env.check(result == 0, "stress lot entry accepted");
      und_list.push_back(und);
    end
    hot_und = und_list[0];
    hot_options.delete();
    opt_list.delete();
    for (int i = 0; i < 16; i++) begin
      int opt = 1000 + 613 * i;
      int und = i < 4 ? hot_und : und_list[1+i%5];
      int hedge_units = env.rng.range(-3 * 65536, 3 * 65536);
      env.opt_write(opt, und, hedge_units);
      if (i < 4) hot_options.push_back(opt);
      opt_list.push_back(opt);
    end
  endtask

  function btw_tb_frame datagram_frame(int line, btw_tb_datagram_t d, bit lost);
    btw_tb_frame f = new();
    f.build(d.vlan, line ? BTW_TB_IP_B : BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION, d.first,
            d.records, 1);
    // a lost copy keeps its length and fails the IPv4 header checksum
    if (lost) f.data[(d.vlan?18 : 14)+10] ^= 8'hFF;
    return f;
  endfunction

  // one write every 4 cycles: event pops first, then commands and configuration
  task host_traffic();
    int step = 0;
    while (!host_stop) begin
      longint started = env.ctl.cycle;
      if (pop_wanted) begin
        env.reg_write(BTW_EVQ_POP, 1);
        pop_wanted = 1'b0;
      end else begin
        // a hot option is read and written back with its own entry, so its order against
        // the records that meet it at the table port does not matter
        case (step % 12)
          0: env.reg_write(BTW_CMD_ARG0, hot_options[env.rng.below(4)]);
          1: env.reg_write(BTW_CMD_ARG0 + 4, 32'h8000_0000 | hot_und);
          2: env.reg_write(BTW_CMD_OP, BTW_OP_OPT_READ);
          3: env.reg_write(BTW_CMD_ARG0 + 8, env.reg_value(BTW_RESULT0 + 4));
          4: env.reg_write(BTW_CMD_OP, BTW_OP_OPT_WRITE);
          5: env.reg_write(BTW_CMD_ARG0, hot_und);
          6: env.reg_write(BTW_CMD_ARG0 + 4, btw_tb_uint_t'(env.rng.range(-200000, 200000)));
          7:
          env.reg_write(BTW_CMD_ARG0 + 8, env.reg_value(BTW_CMD_ARG0 + 4
                        ) >> 31 ? 32'hFFFF_FFFF : 0);
          8: env.reg_write(BTW_CMD_OP, BTW_OP_ADJUST);
          9: env.reg_write(BTW_CMD_OP, BTW_OP_EVALUATE);
          10: env.reg_write(BTW_SCRUB_INTERVAL, env.rng.range(0, 40));
          default: env.reg_write(env.rng.chance(50) ? BTW_CLORDID : BTW_GAP_TIMER, 1000000);
        endcase
        step++;
      end
      host_writes++;
      while (env.ctl.cycle < started + 4) @(posedge env.ctl.clk);
    end
  endtask

  // reads the oldest event, matches it against the model and asks the writer to pop it
  task event_reader();
    while (!host_stop) begin
      int unsigned w[4];
      int unsigned count;
      env.reg_read(BTW_EVQ_W0, w[0]);
      if (w[0] == 0 || pop_wanted) begin
        repeat (4) @(posedge env.ctl.clk);
        continue;
      end
      for (int i = 1; i < 4; i++) env.reg_read(BTW_EVQ_W0 + 4 * i, w[i]);
      env.check(btw_model_evt_match(int'(w[0]), int'(w[1]), int'(w[2]), int'(w[3])) != 0, $sformatf(
                "unexpected event %08x %08x %08x %08x", w[0], w[1], w[2], w[3]));
      host_events++;
      pop_wanted = 1'b1;
      while (pop_wanted && !host_stop) @(posedge env.ctl.clk);
      env.reg_read(BTW_EVQ_COUNT, count);
      if (count > events_peak) events_peak = count;
    end
  endtask

  task test_stress(int datagrams = 2000);
    int unsigned opt_list[$];
    btw_tb_datagram_t plan[$];
    longint unsigned seq = 1 + env.rng.below(1 << 30);
    longint unsigned first = seq;
    int records = 0;
    int sent[2] = '{0, 0};
    int unsigned value;
    int unsigned done;

    // long messages keep the commit events slower than the host can read them
    env.wait_init();
    env.configure_lines();
    env.configure_template(128, 1);
    stress_tables(opt_list);
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;

    // numbers lost on one line are carried by the other, never lost on both
    for (int d = 0; d < datagrams; d++) begin
      btw_tb_datagram_t g;
      int count = env.rng.range(1, 8);
      g.first  = seq;
      g.vlan   = env.rng.chance(20);
      g.lost_a = env.line_b && env.rng.chance(5);
      g.lost_b = !g.lost_a && env.rng.chance(5);
      for (int r = 0; r < count; r++) begin
        int opt = env.rng.chance(80) ? hot_options[env.rng.below(4)] : opt_list[env.rng.below(16)];
        g.records.push_back('{opt: opt, side: env.rng.range(0, 1), qty: env.rng.range(1, 300)});
      end
      plan.push_back(g);
      seq += count;
      records += count;
    end

    // line B runs 44 cycles behind line A, longer than any frame, so its copy of a number
    // never meets line A's open frame
    host_stop  = 1'b0;
    pop_wanted = 1'b0;
    fork
      host_traffic();
      event_reader();
    join_none
    wait_lines_idle();
    foreach (plan[d]) begin
      btw_tb_frame a = datagram_frame(0, plan[d], plan[d].lost_a);
      env.send(0, a);
      if (!plan[d].lost_a) sent[0] += plan[d].records.size();
      if (env.line_b) begin
        btw_tb_frame b = datagram_frame(1, plan[d], plan[d].lost_b);
        if (d == 0) b.idle_before = 44;
        env.send(1, b);
        if (!plan[d].lost_b) sent[1] += plan[d].records.size();
      end
    end
    while (!env.mac[0].idle() || !env.mac[1].idle()) @(posedge env.ctl.clk);
    host_stop = 1'b1;
    repeat (50) @(posedge env.ctl.clk);
    if (pop_wanted) begin
      env.reg_write(BTW_EVQ_POP, 1);
      pop_wanted = 1'b0;
    end
    for (int i = 0; i < 200; i++) begin
      env.reg_read(BTW_CMD_PENDING, value);
      if (value == 0) break;
      repeat (20) @(posedge env.ctl.clk);
    end
    env.wait_quiet();
    env.check_state();
    env.reg_check(BTW_CMD_DONE);

    // no record dropped
    for (int line = 0; line < (env.line_b ? 2 : 1); line++) begin
      counter_read(16 * line + 1, value);
      env.check(value == sent[line], $sformatf(
                "line %s issued %0d records, %0d sent intact", line ? "B" : "A", value, sent[line]
                ));
    end
    counter_read(BTW_CNT_WIN_ACCEPTED, value);
    env.check(value == records, $sformatf(
              "%0d numbers accepted, %0d sent from %0d", value, records, first));
    env.check(btw_model_session_next(0) == longint'(seq), $sformatf(
              "commit point %0d, expected %0d", btw_model_session_next(0), seq));
    env.reg_read(BTW_CMD_DONE, done);
    env.check(host_writes > datagrams && env.commits > 0, $sformatf(
              "%0d host writes, %0d commands, %0d events read, %0d hedges",
              host_writes,
              done,
              host_events,
              env.commits
              ));
    env.check(events_peak < 48, $sformatf(
              "event queue peaked at %0d, below the informational limit", events_peak));
    $display("stress: %0d host writes, %0d commands, %0d events read, event queue peak %0d",
             host_writes, done, host_events, events_peak);
  endtask

  virtual task run(string name);
    case (name)
      "late_fail": test_late_fail();
      "both_fail": test_both_fail();
      "dup_b": test_dup_b();
      "backtoback": test_backtoback();
      "stress": test_stress();
      default: super.run(name);
    endcase
  endtask
endclass
