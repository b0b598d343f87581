class btw_tb_meet_tests extends btw_tb_cover_tests;
  localparam int QtyBeat = 8;
  localparam int FirstOffset = -3;
  localparam int LastOffset = 20;
  localparam int Attempts = 20;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  // port-level timing

  // the cycle in which the host port took both the address and the data of a write
  task watch_write(output longint accepted);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge env.ctl.clk);
      if (env.host.vif.awvalid === 1'b1 && env.host.vif.awready === 1'b1) aw_done = 1'b1;
      if (env.host.vif.wvalid === 1'b1 && env.host.vif.wready === 1'b1) w_done = 1'b1;
    end
    accepted = env.ctl.cycle;
  endtask

  // The design can still present a first beat in the cycle after the doorbell is accepted and
  // then abort it for the kill, so the model takes the kill after that beat is sampled. An abort
  // beat cannot be accepted earlier. Orders dropped by the kill leave no hedge to time.
  task kill_now(output longint accepted);
    int resp;
    int expected;
    fork
      begin
        watch_write(accepted);
        @(posedge env.ctl.clk);
        @(negedge env.ctl.clk);
        expected = btw_model_reg_write(BTW_CMD_OP, BTW_OP_KILL);
        env.fills.delete();
      end
      env.host.write_now(BTW_CMD_OP, BTW_OP_KILL, resp);
    join
    env.check(resp == expected, $sformatf("KILL doorbell: bresp %0d, expected %0d", resp, expected
              ));
  endtask

  task wait_frame_start(int line, output longint start);
    do @(posedge env.ctl.clk); while (env.mac[line].vif.tvalid !== 1'b1);
    start = env.ctl.cycle;
  endtask

  task pos_zero(int und);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0] = und;
    env.command(BTW_OP_POS_WRITE, args, 5, result);
  endtask

  task kill_idle();
    int unsigned args[8] = '{default: 0};
    int result;
    env.command(BTW_OP_KILL, args, 0, result);
  endtask

  // arms again and counts the egress beats that follow
  task arm_quiet(output int beats);
    int previous;
    env.wait_quiet();
    previous = env.tcp.beats;
    env.arm();
    env.wait_quiet();
    beats = env.tcp.beats - previous;
  endtask

  // a stale order sent after ARM leaves a position that the next round must not inherit
  task restore(int und);
    int beats;
    kill_idle();
    env.wait_quiet();
    pos_zero(und);
    arm_quiet(beats);
  endtask

  // kill against the fill's quantity beat

  // The host port draws a lead of up to two cycles between address and data, so a round
  // aims at its offset with the middle lead and repeats until every offset was reached.
  task test_kill_late();
    longint unsigned seq = 1000;
    longint start;
    longint qty_beat;
    longint launch;
    longint accepted;
    int base = -1;
    int offset;
    int beats;
    int rounds = 0;
    bit hit[int];
    int missed = 0;

    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    for (int target = FirstOffset; target <= LastOffset; target++) begin
      for (int attempt = 0; attempt < Attempts && !hit.exists(target); attempt++) begin
        env.wait_quiet(50);
        @(posedge env.ctl.clk);
        env.send(0, single(0, seq++, 7, 0, 10));
        wait_frame_start(0, start);
        qty_beat = start + QtyBeat;
        launch   = qty_beat + target - (base < 0 ? 1 : base) - 1;
        while (env.ctl.cycle < launch) @(posedge env.ctl.clk);
        @(negedge env.ctl.clk);
        kill_now(accepted);
        offset = int'(accepted - qty_beat);
        hit[offset] = 1'b1;
        if (base < 0 || accepted - launch < base) base = int'(accepted - launch);
        rounds++;
        $display("kill_late round %0d: quantity beat %0d, kill accepted %0d (offset %0d)", rounds,
                 qty_beat, accepted, offset);

        env.wait_quiet();
        pos_zero(3);
        arm_quiet(beats);
        env.check(beats == 0, $sformatf(
                  "kill %0d cycles after the quantity beat, position written to zero: %0d egress beats after ARM",
                  offset,
                  beats
                  ));
        env.check_state();
        if (beats != 0) restore(3);
      end
    end

    for (int target = FirstOffset; target <= LastOffset; target++)
      if (!hit.exists(target)) missed++;
    env.check(missed == 0, $sformatf(
              "kill offsets %0d to %0d reached in %0d rounds, %0d missed",
              FirstOffset,
              LastOffset,
              rounds,
              missed
              ));
    $display("kill_late: %0d rounds, %0d commits, %0d aborts", rounds, env.commits, env.aborts);
  endtask

  // a fill applied while disarmed

  task test_fill_disarmed();
    btw_tb_record_t fills[$];
    int unsigned status;
    int beats;
    int previous;
    longint unsigned seq = 1000;

    setup(0);
    directed_tables();
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;
    fills.push_back('{opt: 7, side: 0, qty: 10});
    fills.push_back('{opt: 9, side: 1, qty: 30});
    fills.push_back('{opt: 7, side: 1, qty: 20});
    fills.push_back('{opt: 7, side: 0, qty: 400});

    foreach (fills[i]) begin
      kill_idle();
      env.reg_read(BTW_STATUS, status);
      env.check(!status[1], "engine disarmed by the kill");
      previous = env.tcp.beats;
      env.send(0, single(0, seq++, fills[i].opt, fills[i].side, fills[i].qty));
      env.wait_quiet();
      env.check(env.tcp.beats == previous, $sformatf(
                "fill %0d while disarmed: %0d egress beats", i, env.tcp.beats - previous));
      pos_zero(3);
      arm_quiet(beats);
      env.check(
          beats == 0, $sformatf(
          "fill %0d while disarmed, position written to zero: %0d egress beats after ARM", i, beats
          ));
      env.check_state();
      if (beats != 0) restore(3);
    end

    // the engine still hedges once armed
    previous = env.commits;
    env.send(0, single(0, seq++, 7, 0, 10));
    env.wait_quiet();
    env.check(env.commits == previous + 1, "hedge after the last ARM");
    env.check_state();
  endtask

  // replays of an index loss in consecutive cycles

  task test_index_burst();
    btw_tb_frame a;
    btw_tb_frame b;
    int unsigned status;
    int unsigned count;
    int expected;
    int previous;
    longint unsigned first = 1000;

    if (!env.line_b) begin
      env.check(0, "index_burst needs line B");
      return;
    end
    setup(0);
    directed_tables();
    env.session_enable(0, first);
    env.arm();
    env.exact = 1;
    flip_option(7, '{OptUnitsCode, OptWordTop});

    for (int lag = 1; lag <= 4; lag++) begin
      a = records_frame(0, first, 8, 7, 0, 10);
      a.mac_error = 1'b1;
      b = records_frame(1, first, 8, 7, 0, 10);
      send_pair(a, 0, b, lag);
      env.wait_quiet();

      // a queue that never filled drops no event
      env.reg_read(BTW_STATUS, status);
      env.reg_read(BTW_EVQ_COUNT, count);
      expected = btw_model_evt_pending();
      if (!status[4])
        env.check(count == expected, $sformatf(
                  "line B %0d cycles behind: %0d events queued, model %0d, STATUS.evq_overflow clear",
                  lag,
                  count,
                  expected
                  ));
      env.check_state();
      first += 8;
    end

    // the host repairs the entry and clears the status bit
    env.opt_write(7, 3, 32'h0001_8000);
    env.reg_write(BTW_STATUS_CLEAR, 32'h30);
    previous = env.commits;
    env.send(0, single(0, first, 7, 0, 10));
    env.wait_quiet();
    env.check(env.commits == previous + 1, "hedge after the option is repaired");
    env.check_state();
  endtask

  virtual task run(string name);
    case (name)
      "kill_late": test_kill_late();
      "fill_disarmed": test_fill_disarmed();
      "index_burst": test_index_burst();
      default: super.run(name);
    endcase
  endtask
endclass
