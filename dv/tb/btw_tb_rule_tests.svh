class btw_tb_rule_tests extends btw_tb_feed_tests;
  localparam int CmdQueueDepth = 8;
  localparam int KillSweepSpan = 40;
  // a doorbell takes at most 2 cycles of lead and its response, far below an arm's sweep
  localparam int KillAnswer = 10;
  // the pause falls after the frame's fourth record
  localparam int SessionPauseBeat = 21;
  localparam int SessionPause = 400;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  task host_command(int op, int unsigned a0, int unsigned a1 = 0, int unsigned a2 = 0,
                    int unsigned a3 = 0, int unsigned a4 = 0);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0] = a0;
    args[1] = a1;
    args[2] = a2;
    args[3] = a3;
    args[4] = a4;
    env.command(op, args, 5, result);
  endtask

  // a record whose quantity completes in the frame's last beat is never issued

  task test_last_beat();
    int unsigned records_before;
    int unsigned records_after;
    longint unsigned seq = 7000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();

    // bytes kept, tag, records sent and records issued
    for (int c = 0; c < 6; c++) begin
      int keep_bytes[6] = '{72, 73, 80, 81, 104, 105};
      bit vlan[6] = '{0, 0, 1, 1, 0, 0};
      int count[6] = '{1, 1, 1, 1, 2, 2};
      int issued[6] = '{0, 1, 0, 1, 1, 2};
      btw_tb_record_t records[$];
      btw_tb_frame good;
      btw_tb_frame cut;
      for (int r = 0; r < count[c]; r++) records.push_back('{opt: 7, side: r, qty: 10 + r});
      good = feed_frame(0, seq, records, vlan[c]);
      cut  = good.copy();
      cut.truncate(good.data.size() - keep_bytes[c]);
      cut.expect_outcome = issued[c] == 0 ? BTW_RX_DROP_SHORT : BTW_RX_LEN;
      cut.name = $sformatf("cut_to_%0d", keep_bytes[c]);

      counter_read(1, records_before);
      env.send(0, cut);
      env.wait_quiet();
      counter_read(1, records_after);
      env.check(records_after - records_before == issued[c], $sformatf(
                "frame of %0d bytes issued %0d records, expected %0d",
                keep_bytes[c],
                records_after - records_before,
                issued[c]
                ));
      env.send(0, good);
      env.wait_quiet();
      env.check_state();
      seq += count[c];
    end
  endtask

  // overflow and option freezes, fills on a frozen underlying, rejection order

  task test_freeze();
    longint unsigned seq = 8000;
    longint big = 64'h7FFF_FFFF_FFFF_0000;
    btw_tb_record_t records[$];
    btw_tb_frame f;
    int hedges;
    setup(0);
    directed_tables();
    env.opt_write(20, 7, 32'h0001_8000);
    env.opt_write(21, 3, 32'h0000_4000);
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    // a fill that would overflow R is not applied, and its rollback still subtracts it
    host_command(BTW_OP_POS_WRITE, 7, big[31:0], big[63:32], 0, 0);
    f = single(0, seq, 20, 0, 10);
    f.mac_error = 1'b1;
    env.send(0, f);
    env.wait_quiet();
    env.check_state();
    env.check(btw_model_pos_field(7, BTW_POS_F_R) == big - 64'hF_0000, $sformatf(
              "rollback of the unapplied fill leaves R 0x%016x", btw_model_pos_field(7, BTW_POS_F_R)
              ));
    env.send(0, single(0, seq++, 20, 1, 4));
    env.wait_quiet();
    env.check_state();

    // the net hedge overflows on an IOC remainder
    host_command(BTW_OP_POS_WRITE, 7, 0, 0, 32'hFFFF_FFFB, 32'h0000_7FFF);
    host_command(BTW_OP_IOC_REMAINDER, 7, 32'hFFFF_FFF6);
    env.wait_quiet();
    env.check_state();

    // a frozen underlying keeps taking fills and sends nothing until it is unfrozen
    hedges = env.messages_of(3);
    host_command(BTW_OP_POS_WRITE, 3, 0, 0, 32'hFFFF_FFFB, 32'h0000_7FFF);
    host_command(BTW_OP_IOC_REMAINDER, 3, 32'hFFFF_FFF6);
    env.send(0, single(0, seq++, 21, 1, 400));
    env.wait_quiet();
    env.check_state();
    env.check(env.messages_of(3) == hedges, "no hedge for a frozen underlying");
    host_command(BTW_OP_POS_WRITE, 3, 0, 0, 0, 0);
    host_command(BTW_OP_UNFREEZE, 3);
    env.send(0, single(0, seq++, 7, 0, 10));
    env.wait_quiet();
    env.check(env.messages_of(3) > hedges, "hedge after the underlying is unfrozen");
    env.check_state();

    // rejection reasons: option id, then side, then quantity, then the option entry
    records.push_back('{opt: 16384, side: 2, qty: 0});
    records.push_back('{opt: 7, side: 2, qty: 0});
    records.push_back('{opt: 7, side: 1, qty: 524288});
    records.push_back('{opt: 7, side: 0, qty: 0});
    records.push_back('{opt: 30, side: 0, qty: 5});
    records.push_back('{opt: 8, side: 0, qty: 524287});
    env.send(0, feed_frame(0, seq, records));
    seq += records.size();
    env.wait_quiet();
    env.check_state();
  endtask

  // an undo voids or withdraws the unstarted order of its underlying

  task test_void();
    longint unsigned seq = 9000;
    int hedges;
    setup(0);
    directed_tables();
    env.opt_write(12, 5, 32'h0001_0000);
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    // the later fill takes the number below the failed frame's, so no hole holds the order
    for (int later_fill = 0; later_fill < 2; later_fill++) begin
      btw_tb_frame good = single(0, seq + 1 + later_fill, 7, 0, 10);
      btw_tb_frame bad = failing(good, 0);
      hedges = env.messages_of(3);

      // a message for another underlying holds the egress while the order waits
      env.tcp.ready_percent = 0;
      env.send(0, single(0, seq, 12, 0, 10));
      env.send(0, bad);
      if (later_fill) env.send(0, single(0, seq + 1, 9, 0, 40));
      while (!env.mac[0].idle()) @(posedge env.ctl.clk);
      repeat (100) @(posedge env.ctl.clk);
      env.tcp.ready_percent = 100;
      env.wait_quiet();
      env.check(env.messages_of(3) == hedges + later_fill, $sformatf(
                "%0d hedges for the underlying whose fills were rolled back, expected %0d",
                env.messages_of(
                    3
                ) - hedges,
                later_fill
                ));
      env.send(0, good);
      env.wait_quiet();
      env.check_state();
      seq += 2 + later_fill;
    end
  endtask

  // reset in the middle of a frame: its rest is ignored unless the MAC pauses inside it,
  // and a frame after an idle cycle is kept

  task test_reset_cut();
    int unsigned status;
    setup(0);
    for (int kind = 0; kind < 3; kind++) begin
      btw_tb_frame cut = records_frame(0, 100, 8, 7, 0, 10);
      btw_tb_frame next = single(0, 108, 7, 0, 10);
      env.configure_lines();
      if (kind == 1) begin
        cut.pause_at = 30;
        cut.pause_cycles = 2;
      end
      if (kind < 2) begin
        env.send(0, cut);
        env.send(0, next);
        while (env.mac[0].current != cut || env.mac[0].beat < 10) @(posedge env.ctl.clk);
        env.reset_dut(4);
      end else begin
        fork
          env.reset_dut(4);
          begin
            @(negedge env.ctl.clk);
            env.send(0, next);
          end
        join
      end
      while (!env.mac[0].idle()) @(posedge env.ctl.clk);
      env.reg_read(BTW_STATUS, status);
      env.check(status[0], "frames after the reset arrived while STATUS.init_busy was set");
      env.wait_init();
      env.check(env.reg_value(BTW_COUNTER0 + 4 * 8) == (kind == 1 ? 2 : 1), $sformatf(
                "model counts %0d frames in RX_DROP_INIT after reset %0d",
                env.reg_value(
                    BTW_COUNTER0 + 4 * 8
                ),
                kind
                ));
      env.check_state();
    end

    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    env.send(0, single(0, 1000, 7, 0, 10));
    env.wait_quiet();
    env.check_state();
    env.check(env.commits == 1, "hedge after the resets");
  endtask

  // reset of one cycle in mid-traffic

  // dual-feed datagrams of 8 records, back to back; line A's copy fails now and then and
  // is sent again at once in the slim build, where line B carries nothing
  task dual_feed(ref longint unsigned seq, ref int opt_list[$], input int datagrams,
                 input int fail_percent);
    for (int d = 0; d < datagrams; d++) begin
      longint unsigned draw = env.rng.next64();
      btw_tb_frame a = random_datagram(0, seq, 8, opt_list, draw);
      bit a_fails = env.rng.chance(fail_percent);
      env.send(0, a_fails ? failed_copy(a) : a);
      if (env.line_b) begin
        btw_tb_frame b = random_datagram(1, seq, 8, opt_list, draw);
        if (d == 0) b.idle_before = env.rng.range(1, 6);
        env.send(1, b);
      end else if (a_fails) begin
        env.send(0, a.copy());
      end
      seq += 8;
    end
  endtask

  // the beat on the wire lies inside the records and is neither of the last two beats
  function bit mid_record(int line);
    btw_tb_mac mac = env.mac[line];
    int wire_beat = mac.beat - 1;
    if (mac.current == null || !mac.started || mac.generation != env.generation) return 1'b0;
    return wire_beat >= 9 && wire_beat <= last_beat(mac.current) - 2;
  endfunction

  function bit message_mid_flight();
    return env.tcp.open != null && env.tcp.open.keep.size() > 0;
  endfunction

  task test_reset_one();
    int und_list[$];
    int opt_list[$];
    longint unsigned seq = 90000;
    int accesses[3] = '{BTW_TB_ACCESS_READ, BTW_TB_ACCESS_WRITE, BTW_TB_ACCESS_BOTH};
    int unsigned value;

    env.reset_edge_check = 1'b1;
    setup(1);
    foreach (accesses[round]) begin
      int waited = 0;
      int resp;

      random_tables(8, 24, und_list, opt_list);
      env.session_enable(0, seq);
      env.arm();
      env.tcp.ready_percent = 25;

      // traffic, and a message on the egress before the commands are queued
      wait_lines_idle();
      dual_feed(seq, opt_list, 16, 0);
      while (!message_mid_flight() && waited++ < 2000) @(posedge env.ctl.clk);
      env.check(message_mid_flight(), $sformatf("round %0d: a message on the egress", round));

      // an arm sweeps every underlying, so the reads behind it stay queued
      env.reg_write(BTW_CMD_OP, BTW_OP_ARM);
      for (int i = 0; i < 3; i++) begin
        env.reg_write(BTW_CMD_ARG0, und_list[i]);
        env.reg_write(BTW_CMD_OP, BTW_OP_POS_READ);
      end
      env.host.read(BTW_CMD_PENDING, value, resp);
      env.check(value >= 2, $sformatf("round %0d: %0d commands queued", round, value));

      waited = 0;
      while (!(mid_record(
          0
      ) && (!env.line_b || mid_record(
          1
      )) && message_mid_flight()) &&
      waited++
      < 1000)
      @(posedge env.ctl.clk);
      env.check(mid_record(0) && (!env.line_b || mid_record(1)) && message_mid_flight(), $sformatf(
                "round %0d: lines inside a record and a message mid-flight", round));
      $display(
          "reset_one round %0d: reset in cycle %0d, line A beat %0d, line B beat %0d, %0d beats of the message accepted",
          round, env.ctl.cycle, env.mac[0].beat - 1, env.line_b ? env.mac[1].beat - 1 : -1,
          env.tcp.open == null ? 0 : env.tcp.open.keep.size());

      // the rest of each cut frame is ignored, and the frame right behind it is dropped
      // while the tables are cleared
      for (int line = 0; line < (env.line_b ? 2 : 1); line++) begin
        longint unsigned draw = env.rng.next64();
        btw_tb_frame behind = random_datagram(line, seq, 8, opt_list, draw);
        env.mac[line].flush();
        behind.idle_before = 0;
        env.send(line, behind);
      end
      env.reset_dut(1, accesses[round]);

      env.reg_check(BTW_CMD_PENDING);
      env.reg_check(BTW_CMD_DONE);
      wait_lines_idle();
      env.reg_read(BTW_STATUS, value);
      env.check(value[0], "frames behind the cut ones arrived while STATUS.init_busy was set");
      env.wait_quiet();
      env.check(!env.tcp.expect_lone_abort, $sformatf(
                "round %0d: lone abort beat after the reset", round));

      // traffic after the reset, checked against the restarted model
      setup(1);
      env.check(env.reg_value(BTW_COUNTER0 + 4 * 8) == 1 && (!env.line_b || env.reg_value(
                BTW_COUNTER0 + 4 * 24) == 1), $sformatf(
                "round %0d: model counts one frame per line in RX_DROP_INIT", round));
      random_tables(8, 24, und_list, opt_list);
      env.session_enable(0, seq);
      env.arm();
      env.tcp.ready_percent = 60;
      dual_feed(seq, opt_list, 12, 10);
      env.wait_quiet();
      env.check_state();
    end
    env.check(env.commits > 0, $sformatf("%0d hedges committed after the last reset", env.commits));
  endtask

  // a kill cannot abort a message whose last beat is already on the egress

  task test_kill_last();
    int unsigned args[8] = '{default: 0};
    int result;
    int unsigned status;
    env.wait_init();
    env.configure_lines();
    env.configure_template(12, 0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;

    env.tcp.hold_after = env.tcp.beats + 1;
    env.send(0, single(0, 1000, 7, 0, 10));
    while (!env.mac[0].idle()) @(posedge env.ctl.clk);
    repeat (60) @(posedge env.ctl.clk);
    env.check(
        env.tcp.vif.tvalid === 1'b1 && env.tcp.vif.tlast === 1'b1 && env.tcp.vif.tuser === 1'b0,
        "last beat presented and held before the kill");
    env.command(BTW_OP_KILL, args, 0, result);
    repeat (20) @(posedge env.ctl.clk);
    env.tcp.hold_after = -1;
    env.wait_quiet();
    env.check(env.commits == 1 && env.aborts == 0, $sformatf(
              "message with its last beat presented committed (%0d commits, %0d aborts)",
              env.commits,
              env.aborts
              ));
    env.reg_read(BTW_STATUS, status);
    env.check(!status[1], "engine disarmed by the kill");
    env.check_state();

    // a second order waits for the next arm
    env.send(0, single(0, 1001, 7, 0, 10));
    env.wait_quiet();
    env.check(env.commits == 1, "no hedge while disarmed");
    env.arm();
    env.wait_quiet();
    env.check(env.commits == 2, "hedge after arming again");
    env.check_state();
  endtask

  // a host write to the option that a record is looking up: the record uses the old or the
  // new entry whole, so the residual shows one of the two contributions

  task raw_command(int op, int unsigned arg0, int unsigned arg1 = 0, int unsigned arg2 = 0);
    int unsigned done;
    int unsigned target;
    int resp;
    env.host.read(BTW_CMD_DONE, done, resp);
    target = done + 1;
    env.host.write(BTW_CMD_ARG0, arg0, resp);
    env.host.write(BTW_CMD_ARG0 + 4, arg1, resp);
    env.host.write(BTW_CMD_ARG0 + 8, arg2, resp);
    env.host.write(BTW_CMD_OP, op, resp);
    for (int i = 0; i < 1000 && done != target; i++) env.host.read(BTW_CMD_DONE, done, resp);
    env.check(done == target, $sformatf("command 0x%02x completed", op));
  endtask

  task test_opt_race();
    int unsigned old_units = 32'h0001_8000;
    int unsigned new_units = 32'hFFFF_4000;
    int seen_old = 0;
    int seen_new = 0;
    longint unsigned seq = 11000;
    int resp;
    setup(0);
    env.session_enable(0, seq);

    // underlying 9 has no lot entry, so no order follows; the host ports bypass the model here
    for (int lead = -12; lead <= 30; lead++) begin
      btw_tb_frame f = single(0, seq++, 40, 0, 100);
      int unsigned low;
      int unsigned high;
      longint r;
      raw_command(BTW_OP_OPT_WRITE, 40, 32'h8000_0009, old_units);
      raw_command(BTW_OP_POS_WRITE, 9);
      while (!env.mac[0].idle()) @(posedge env.ctl.clk);
      f.idle_before = lead > 0 ? lead : 0;
      env.mac[0].push(f);
      repeat (lead > 0 ? 0 : -lead) @(posedge env.ctl.clk);
      env.host.write(BTW_CMD_ARG0, 40, resp);
      env.host.write(BTW_CMD_ARG0 + 4, 32'h8000_0009, resp);
      env.host.write(BTW_CMD_ARG0 + 8, new_units, resp);
      env.host.write(BTW_CMD_OP, BTW_OP_OPT_WRITE, resp);
      env.wait_quiet(100);
      raw_command(BTW_OP_POS_READ, 9);
      env.host.read(BTW_RESULT0, low, resp);
      env.host.read(BTW_RESULT0 + 4, high, resp);
      r = {high, low};
      if (r == 100 * longint'(int'(old_units))) seen_old++;
      else if (r == 100 * longint'(int'(new_units))) seen_new++;
      else
        env.check(0, $sformatf(
                  "write %0d cycles after the frame: R 0x%016x is neither entry", lead, r));
    end
    env.check(seen_old > 0 && seen_new > 0, $sformatf(
              "records used the old entry %0d times and the new one %0d times", seen_old, seen_new
              ));

    // the model saw none of these host writes and holds the position at zero
    raw_command(BTW_OP_POS_WRITE, 9);
  endtask

  // a kill swept from before an order starts to after its message commits; the fill is
  // hedged exactly once, by that message or by the one that the next arm sends

  task test_kill_sweep();
    longint unsigned seq = 12000;
    int unsigned args[8] = '{default: 0};
    int result;
    int before_start = 0;
    int aborted = 0;
    int committed_first = 0;
    setup_long_message();
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    for (int pass = 0; pass < 2; pass++) begin
      env.tcp.ready_percent = pass ? 50 : 100;
      for (int delay = 0; delay <= KillSweepSpan; delay++) begin
        int commits = env.commits;
        int aborts = env.aborts;
        int sent = env.mac[0].sent;
        env.send(0, single(0, seq++, 7, 0, 10));
        while (env.mac[0].sent == sent) @(posedge env.ctl.clk);
        repeat (delay) @(posedge env.ctl.clk);
        env.command(BTW_OP_KILL, args, 0, result);
        env.wait_quiet();
        env.check_state();
        if (env.commits > commits) committed_first++;
        else if (env.aborts > aborts) aborted++;
        else before_start++;
        env.check(env.aborts - aborts <= 1 && env.commits - commits <= 1, $sformatf(
                  "kill %0d cycles after the frame: %0d commits and %0d aborts before the arm",
                  delay,
                  env.commits - commits,
                  env.aborts - aborts
                  ));

        env.arm();
        env.wait_quiet();
        env.check_state();
        env.check(env.commits - commits == 1, $sformatf(
                  "kill %0d cycles after the frame (tready %0d%%): %0d hedges committed, expected 1",
                  delay,
                  env.tcp.ready_percent,
                  env.commits - commits
                  ));
      end
    end
    $display("kill_sweep: %0d kills before the start, %0d aborted messages, %0d after the commit",
             before_start, aborted, committed_first);
    env.check(before_start > 0 && aborted > 0 && committed_first > 0, $sformatf(
              "kills fell before the start (%0d), on the message (%0d) and after it (%0d)",
              before_start,
              aborted,
              committed_first
              ));

    // the kill is answered at once while an arm sweeps and the queue behind it is full
    begin
      int unsigned pending;
      int unsigned status;
      int resp;
      longint asked;
      env.reg_write(BTW_CMD_OP, BTW_OP_ARM);
      env.reg_write(BTW_CMD_ARG0, 3);
      for (int i = 1; i < CmdQueueDepth; i++) env.reg_write(BTW_CMD_OP, BTW_OP_POS_READ);
      env.host.read(BTW_CMD_PENDING, pending, resp);
      env.host.read(BTW_STATUS, status, resp);
      env.check(pending == CmdQueueDepth && status[7], $sformatf(
                "queue full behind the arm: %0d pending, cmdq_full %0d", pending, status[7]));
      asked = env.ctl.cycle;
      env.kill_doorbell();
      env.check(env.ctl.cycle - asked <= KillAnswer, $sformatf(
                "kill answered %0d cycles after its doorbell with the queue full, limit %0d",
                env.ctl.cycle - asked,
                KillAnswer
                ));
      for (int i = 0; i < 1000 && pending != 0; i++) env.host.read(BTW_CMD_PENDING, pending, resp);
      env.check(pending == 0, "commands behind the kill complete");
      env.reg_check(BTW_CMD_DONE);
      env.reg_check(BTW_CMD_RESULT);
      for (int i = 0; i < 5; i++) env.reg_check(BTW_RESULT0 + 4 * i);
      env.wait_quiet();
      env.check_state();
      env.send(0, single(0, seq++, 7, 1, 10));
      env.wait_quiet();
      env.arm();
      env.wait_quiet();
      env.check_state();
    end
  endtask

  // session commands while a line's frame is open: its fills keep their verdict in the
  // positions, and the window judges the frame's later records against the new state

  task session_op(int op, longint unsigned first = 0);
    int unsigned args[8] = '{default: 0};
    int result;
    args[1] = first[31:0];
    args[2] = first[63:32];
    env.command(op, args, 3, result);
  endtask

  task wait_paused(int line, btw_tb_frame f);
    while (env.mac[line].current != f || env.mac[line].beat != f.pause_at || !env.mac[line].started)
      @(posedge env.ctl.clk);
    repeat (20) @(posedge env.ctl.clk);
  endtask

  // the records of one frame come faster than a decision, so messages are checked as
  // decisions on a recent position rather than on the position at their first beat
  task test_session_open();
    longint unsigned seq = 13000;
    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();

    // 0 resync above the frame, 1 resync inside it, 2 disable, 3 enable of the live session
    // inside it; the first two frames fail
    for (int round = 0; round < 4; round++) begin
      int aborts = env.aborts;
      int commits = env.commits;
      btw_tb_frame f = records_frame(0, seq, 8, 7, 0, 10);
      f.pause_at = SessionPauseBeat;
      f.pause_cycles = SessionPause;
      f.mac_error = round < 2;
      env.send(0, f);
      wait_paused(0, f);
      env.check(env.tcp.open != null, $sformatf(
                "round %0d: the hedge of the first fills is on the egress before the command", round
                ));
      case (round)
        0: session_op(BTW_OP_SESSION_RESYNC, seq + 100);
        1: session_op(BTW_OP_SESSION_RESYNC, seq + 2);
        2: session_op(BTW_OP_SESSION_DISABLE);
        default: session_op(BTW_OP_SESSION_ENABLE, seq + 6);
      endcase
      env.reg_check(BTW_SESSION_STATE);
      env.reg_check(BTW_COUNTER0 + 4 * BTW_CNT_WIN_ACCEPTED);
      env.wait_quiet();
      env.check_state();
      if (round < 2)
        env.check(env.aborts > aborts && env.commits == commits, $sformatf(
                  "round %0d: the held hedge aborted by the failed frame (%0d aborts, %0d commits)",
                  round,
                  env.aborts - aborts,
                  env.commits - commits
                  ));
      else
        env.check(env.commits > commits && env.aborts == aborts, $sformatf(
                  "round %0d: the held hedge committed (%0d commits, %0d aborts)",
                  round,
                  env.commits - commits,
                  env.aborts - aborts
                  ));
      seq += 200;
      env.session_enable(0, seq);
      env.wait_quiet();
      env.check_state();
    end

    // a resync drops line B's parked copies, so line A's failed frame replays nothing and
    // its numbers are taken again from the next copy
    if (env.line_b) begin
      int unsigned parked;
      int unsigned replayed;
      int unsigned parked_after;
      int unsigned replayed_after;
      btw_tb_frame a = records_frame(0, seq, 8, 9, 1, 20);
      btw_tb_frame a_next = a.copy();
      counter_read(BTW_CNT_WIN_PARKED, parked);
      counter_read(BTW_CNT_WIN_REPLAYED, replayed);
      a.pause_at = last_beat(a);
      a.pause_cycles = SessionPause;
      a.mac_error = 1'b1;
      env.send(0, a);
      wait_paused(0, a);
      env.send(1, records_frame(1, seq, 8, 9, 1, 20));
      while (!env.mac[1].idle()) @(posedge env.ctl.clk);
      repeat (20) @(posedge env.ctl.clk);
      session_op(BTW_OP_SESSION_RESYNC, seq);
      env.wait_quiet();
      env.check_state();
      counter_read(BTW_CNT_WIN_PARKED, parked_after);
      counter_read(BTW_CNT_WIN_REPLAYED, replayed_after);
      env.check(parked_after - parked == 8 && replayed_after == replayed, $sformatf(
                "line B's copies parked (%0d) and none replayed after the resync (%0d)",
                parked_after - parked,
                replayed_after - replayed
                ));
      env.send(0, a_next);
      env.wait_quiet();
      env.check_state();
    end
  endtask

  virtual task run(string name);
    case (name)
      "last_beat": test_last_beat();
      "freeze": test_freeze();
      "void": test_void();
      "reset_cut": test_reset_cut();
      "reset_one": test_reset_one();
      "kill_last": test_kill_last();
      "opt_race": test_opt_race();
      "kill_sweep": test_kill_sweep();
      "session_open": test_session_open();
      default: super.run(name);
    endcase
  endtask
endclass
