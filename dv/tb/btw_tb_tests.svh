typedef struct {
  int     mode;
  int     lot;
  int     band;
  int     order_cap;
  int     pos_cap;
  int     hedge_units;
  int     qty;
  int     side;
  longint hedges[$];
} btw_tb_round_case_t;

class btw_tb_tests;
  btw_tb_env env;
  string     cases;

  function new(btw_tb_env env, string cases);
    this.env   = env;
    this.cases = cases;
  endfunction

  // configuration common to the tests

  task setup(bit random_template);
    env.wait_init();
    env.configure_lines();
    env.configure_template(random_template ? env.rng.range(17, 64) : 24, random_template);
  endtask

  task directed_tables();
    int result;
    env.opt_write(7, 3, 32'h0001_8000);
    env.opt_write(8, 5, 0);
    env.opt_write(9, 3, 32'hFFFF_C000);
    env.lot_write(3, 10, BTW_ROUND_NEAREST, 6, 100, 1000000, result);
    env.lot_write(5, 10, BTW_ROUND_NEAREST, 6, 100, 1000000, result);
  endtask

  function btw_tb_frame feed_frame(int line, longint unsigned seq, btw_tb_record_t records[$],
                                   bit vlan = 0);
    btw_tb_frame f = new();
    f.build(vlan, line ? BTW_TB_IP_B : BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION, seq, records);
    f.name = $sformatf("seq%0d", seq);
    return f;
  endfunction

  function btw_tb_frame single(int line, longint unsigned seq, int opt, int side, int qty);
    btw_tb_record_t records[$];
    records.push_back('{opt: opt, side: side, qty: qty});
    return feed_frame(line, seq, records);
  endfunction

  task play_pcap(string name, output int count);
    btw_tb_pcap pcap = new();
    count = pcap.load({cases, "/", name, ".pcap"}, {cases, "/", name, ".txt"});
    env.check(count > 0, $sformatf("frame set %s loaded (%0d frames)", name, count));
    foreach (pcap.frames[i]) begin
      if (pcap.lines[i] == 1 && !env.line_b) continue;
      env.send(pcap.lines[i], pcap.frames[i]);
    end
  endtask

  function btw_tb_pcap load_pcap(string name);
    btw_tb_pcap pcap = new();
    env.check(pcap.load({cases, "/", name, ".pcap"}, {cases, "/", name, ".txt"}) > 0, $sformatf(
              "frame set %s loaded", name));
    return pcap;
  endfunction

  // smoke: one record, one hedge, exact message

  task test_smoke();
    int count;
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    play_pcap("smoke", count);
    env.wait_quiet();
    env.check_state();
    env.check(env.commits == 1 && env.aborts == 0, $sformatf(
              "one committed hedge (%0d commits, %0d aborts)", env.commits, env.aborts));
    env.check(env.latency_count == 1, "hedge latency measured");
    if (env.committed.size() == 1)
      env.check(env.committed[0].und == 3 && env.committed[0].hedge_units == 20, $sformatf(
                "hedge sells 2 lots of 10: underlying %0d units %0d",
                env.committed[0].und,
                env.committed[0].hedge_units
                ));
  endtask

  // rounding: every mode, the band edge, half a lot, both caps

  function btw_tb_round_case_t round_case(int mode, int lot, int band, int order_cap, int pos_cap,
                                          int hedge_units, int qty, int side, longint hedges[$]);
    btw_tb_round_case_t c;
    c.mode = mode;
    c.lot = lot;
    c.band = band;
    c.order_cap = order_cap;
    c.pos_cap = pos_cap;
    c.hedge_units = hedge_units;
    c.qty = qty;
    c.side = side;
    c.hedges = hedges;
    return c;
  endfunction

  task test_rounding();
    btw_tb_round_case_t table_[$];
    int result;
    longint seq = 5000;

    table_.push_back(round_case(BTW_ROUND_ZERO, 100, 100, 100, 1000000, 32'h0064_0000, 1, 0, '{100}
                     ));
    table_.push_back(round_case(BTW_ROUND_ZERO, 100, 100, 100, 1000000, 32'h0063_FFFF, 1, 0, '{}));
    table_.push_back(round_case(BTW_ROUND_NEAREST, 10, 6, 100, 1000000, 32'h000F_0000, 1, 0, '{20}
                     ));
    table_.push_back(round_case(BTW_ROUND_NEAREST, 10, 6, 100, 1000000, 32'h000E_FFFF, 1, 0, '{10}
                     ));
    table_.push_back(round_case(BTW_ROUND_NEAREST, 10, 6, 100, 1000000, 32'h000F_0000, 1, 1, '{-20}
                     ));
    table_.push_back(round_case(BTW_ROUND_NEAREST, 10, 6, 100, 1000000, 32'h0006_0000, 1, 0, '{10}
                     ));
    table_.push_back(round_case(BTW_ROUND_NEAREST, 10, 6, 100, 1000000, 32'h0005_FFFF, 1, 1, '{}));
    table_.push_back(round_case(BTW_ROUND_AWAY, 10, 10, 100, 1000000, 32'h000A_0001, 1, 0, '{20}));
    table_.push_back(round_case(BTW_ROUND_AWAY, 10, 10, 100, 1000000, 32'h000A_0000, 1, 1, '{-10}));
    table_.push_back(round_case(
                     BTW_ROUND_ZERO, 10, 10, 3, 1000000, 32'h0001_0000, 100, 0, '{30, 30, 30, 10}));
    table_.push_back(round_case(BTW_ROUND_ZERO, 10, 10, 100, 25, 32'h0001_0000, 100, 0, '{20}));
    table_.push_back(round_case(BTW_ROUND_ZERO, 10, 10, 100, 25, 32'h0001_0000, 100, 1, '{-20}));
    table_.push_back(round_case(
                     BTW_ROUND_ZERO, 1, 1, 65535, -1, 32'h0001_0000, 70000, 0, '{65535, 4465}));
    table_.push_back(round_case(
                     BTW_ROUND_AWAY, 7, 7, 1000, 1000000, 32'h0000_0001, 524287, 1, '{-14}));

    setup(0);
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;
    foreach (table_[i]) begin
      int und = 100 + 7 * i;
      int first = env.committed.size();
      env.opt_write(200 + i, und, table_[i].hedge_units);
      env.lot_write(und, table_[i].lot, table_[i].mode, table_[i].band, table_[i].order_cap,
                    table_[i].pos_cap, result);
      env.check(result == 0, $sformatf("rounding case %0d lot entry accepted", i));
      env.send(0, single(0, seq++, 200 + i, table_[i].side, table_[i].qty));
      env.wait_quiet();
      env.check(env.committed.size() - first == table_[i].hedges.size(), $sformatf(
                "rounding case %0d: %0d hedges, expected %0d",
                i,
                env.committed.size() - first,
                table_[i].hedges.size()
                ));
      for (int k = 0; k < table_[i].hedges.size() && first + k < env.committed.size(); k++)
      env.check(
          env.committed[first+k].und == und && env.committed[first+k].hedge_units == table_[i].hedges[k],
          $sformatf(
          "rounding case %0d hedge %0d: %0d units, expected %0d",
          i,
          k,
          env.committed[first+k].hedge_units,
          table_[i].hedges[k]
          ));
    end
    env.check_state();
  endtask

  // rollback: each failed verdict on a frame whose hedge is mid-message

  task test_rollback();
    btw_tb_pcap pcap = load_pcap("rollback");
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    foreach (pcap.frames[i]) begin
      int commits = env.commits;
      int aborts = env.aborts;
      bit failing = pcap.frames[i].expect_outcome != BTW_RX_OK;
      env.send(pcap.lines[i], pcap.frames[i]);
      env.wait_quiet();
      env.check_state();
      if (failing)
        env.check(env.aborts == aborts + 1 && env.commits == commits, $sformatf(
                  "frame %s: hedge aborted (%0d aborts, %0d commits)",
                  pcap.frames[i].name,
                  env.aborts - aborts,
                  env.commits - commits
                  ));
      else
        env.check(env.commits == commits + 1 && env.aborts == aborts, $sformatf(
                  "frame %s: hedge committed (%0d commits, %0d aborts)",
                  pcap.frames[i].name,
                  env.commits - commits,
                  env.aborts - aborts
                  ));
    end
  endtask

  // random line A traffic, one record per datagram

  task random_tables(int unds, int options, ref int und_list[$], ref int opt_list[$]);
    int result;
    int used_und[int];
    int used_opt[int];
    und_list.delete();
    opt_list.delete();
    while (und_list.size() < unds) begin
      int und = env.rng.range(0, 1023);
      int lot = env.rng.chance(20) ? 1 : env.rng.range(1, 400);
      int mode = env.rng.range(0, 2);
      int band;
      if (used_und.exists(und)) continue;
      used_und[und] = 1;
      case (mode)
        BTW_ROUND_NEAREST: band = lot / 2 + 1 + env.rng.range(0, lot);
        BTW_ROUND_AWAY: band = lot + env.rng.range(0, lot);
        default: band = env.rng.range(0, 2 * lot);
      endcase
      env.lot_write(und, lot, mode, band, env.rng.range(1, 30), env.rng.chance(80
                    ) ? 32'h7FFF_FFFF : lot * env.rng.range(1, 100), result);
      env.check(result == 0, "random lot entry accepted");
      und_list.push_back(und);
    end
    while (opt_list.size() < options) begin
      int opt = env.rng.range(0, 16383);
      int hedge_units = env.rng.range(-4 * 65536, 4 * 65536);
      if (used_opt.exists(opt)) continue;
      used_opt[opt] = 1;
      if (env.rng.chance(10)) hedge_units = hedge_units & ~32'hFFFF;
      env.opt_write(opt, und_list[env.rng.below(und_list.size())], hedge_units);
      opt_list.push_back(opt);
    end
  endtask

  function btw_tb_frame random_frame(longint unsigned seq, ref int opt_list[$]);
    btw_tb_record_t records[$];
    btw_tb_frame f;
    int opt = opt_list[env.rng.below(opt_list.size())];
    int side = env.rng.range(0, 1);
    int qty = env.rng.chance(10) ? env.rng.range(1, 5000) : env.rng.range(1, 200);
    case (env.rng.below(
        100
    ))
      0: opt = 16384 + env.rng.range(0, 1000);
      1: side = 2;
      2: qty = 0;
      3: opt = (opt + 1) % 16384;
      default: ;
    endcase
    records.push_back('{opt: opt, side: side, qty: qty});
    f = new();
    f.build(env.rng.chance(20), BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION, seq, records,
            !env.rng.chance(10));
    f.idle_before = env.rng.chance(70) ? 0 : env.rng.range(1, 30);
    return f;
  endfunction

  // a failed copy is followed by its good retransmission, so the window sees no hole
  function void send_with_failures(btw_tb_frame good, int fail_percent);
    if (env.rng.chance(fail_percent)) begin
      btw_tb_frame bad = good.copy();
      case (env.rng.below(
          4
      ))
        0: bad.mac_error = 1'b1;
        1: begin
          bad.data[bad.data.size()-1] ^= 8'h01;
          if (bad.data[bad.udp_offset+6] == 0 && bad.data[bad.udp_offset+7] == 0)
            bad.mac_error = 1'b1;
        end
        2: bad.truncate(env.rng.range(1, 20));
        default: bad.extend(env.rng.range(1, 16));
      endcase
      env.send(0, bad);
    end
    env.send(0, good);
  endfunction

  task test_random_a(int records = 2000, int burst = 20);
    int und_list[$];
    int opt_list[$];
    longint unsigned seq = {env.rng.next64()} >> 8;
    setup(1);
    random_tables(16, 48, und_list, opt_list);
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;
    for (int sent = 0; sent < records; sent += burst) begin
      for (int i = 0; i < burst; i++) send_with_failures(random_frame(seq++, opt_list), 5);
      env.wait_quiet();
      if ((sent / burst) % 10 == 9 || sent + burst >= records) env.check_state();
      else env.drain_events();
    end
    env.check(env.commits > 0, $sformatf("random traffic committed %0d hedges", env.commits));
  endtask

  // reset in mid-traffic

  task test_reset();
    int und_list[$];
    int opt_list[$];
    longint unsigned seq = 77000;
    int unsigned status;
    btw_tb_frame early;

    setup(1);
    random_tables(8, 24, und_list, opt_list);
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;
    for (int i = 0; i < 60; i++) send_with_failures(random_frame(seq++, opt_list), 5);
    repeat (env.rng.range(150, 600)) @(posedge env.ctl.clk);

    env.mac[0].flush();
    env.reset_dut(env.rng.range(2, 12), BTW_TB_ACCESS_BOTH);
    early = random_frame(seq, opt_list);
    early.idle_before = 0;
    env.send(0, early);
    while (!env.mac[0].idle()) @(posedge env.ctl.clk);
    repeat (4) @(posedge env.ctl.clk);
    env.reg_read(BTW_STATUS, status);
    env.check(status[0], "frame received while STATUS.init_busy was set");

    env.wait_quiet();
    setup(1);
    random_tables(8, 24, und_list, opt_list);
    env.session_enable(0, seq);
    env.arm();
    for (int i = 0; i < 100; i++) send_with_failures(random_frame(seq++, opt_list), 5);
    env.wait_quiet();
    env.check_state();
    env.check(!env.tcp.expect_lone_abort, "lone abort beat seen after reset");
  endtask

  // header faults, tags and record rejections

  task test_rx_faults();
    int count;
    setup(0);
    directed_tables();
    env.reg_write(BTW_LINE_IP0 + 8, BTW_TB_IP_A);
    env.reg_write(BTW_LINE_PORT0 + 8, BTW_TB_PORT + 1);
    env.reg_write(BTW_SESSION_ID0 + 4, BTW_TB_SESSION + 1);
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    play_pcap("rx_faults", count);
    env.wait_quiet();
    env.check_state();
  endtask

  // identity and reset values of the registers
  task test_id();
    int unsigned addr;
    env.wait_init();
    env.reg_check(BTW_ID);
    env.reg_check(BTW_BUILD);
    env.reg_check(BTW_STATUS);
    for (addr = BTW_GAP_TIMER; addr <= BTW_SESSION_STATE; addr += 4) env.reg_check(addr);
    for (addr = BTW_CMD_PENDING; addr <= BTW_EVQ_COUNT; addr += 4) env.reg_check(addr);
    for (addr = BTW_LINE_IP0; addr < BTW_SESSION_ID0 + 32; addr += 4) env.reg_check(addr);
    env.reg_write(BTW_TPL_LENGTH, 8);
    env.reg_write(BTW_TPL_LENGTH, 129);
    env.reg_write(BTW_TPL_LENGTH, 9);
    env.reg_write(BTW_ID, 0);
    env.reg_check(BTW_TPL_LENGTH);
    env.reg_check(BTW_ID);
  endtask

  // two lines with independent loss, duplication, reordering and failed copies

  function btw_tb_frame random_datagram(int line, longint unsigned first, int count,
                                        ref int opt_list[$], longint unsigned draw);
    btw_tb_record_t records[$];
    btw_tb_rng pick = new(draw);
    btw_tb_frame f = new();
    for (int r = 0; r < count; r++) begin
      int opt = opt_list[pick.below(opt_list.size())];
      records.push_back('{opt: opt, side: pick.range(0, 1), qty: pick.range(1, 300)});
    end
    f.build(env.rng.chance(20), line ? BTW_TB_IP_B : BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION,
            first, records, !env.rng.chance(10));
    return f;
  endfunction

  function btw_tb_frame failed_copy(btw_tb_frame good);
    btw_tb_frame bad = good.copy();
    case (env.rng.below(
        3
    ))
      0: bad.mac_error = 1'b1;
      1: bad.extend(env.rng.range(1, 9));
      default: bad.truncate(env.rng.range(1, 20));
    endcase
    return bad;
  endfunction

  // a hole on line A repaired by line B releases the held hedge within 6 cycles
  task test_gap();
    int unsigned value;
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;

    env.send(0, single(0, 1001, 7, 0, 10));
    env.wait_quiet(400);
    env.check(env.messages_started == 0, "no hedge while the session has a hole");
    env.reg_check(BTW_STATUS);
    env.reg_check(BTW_SESSION_STATE);

    env.send(1, single(1, 1000, 8, 0, 1));
    env.wait_quiet();
    env.check(env.messages_started == 1, "hedge after the hole is filled");
    env.check(env.last_first_cycle - env.last_record_beat[1] <= 6, $sformatf(
              "hedge %0d cycles after the missing copy, limit 6",
              env.last_first_cycle - env.last_record_beat[1]
              ));
    env.check_state();

    // a hole that only the gap timer closes
    env.reg_write(BTW_GAP_TIMER, 3000);
    env.send(0, single(0, 1003, 7, 0, 10));
    env.wait_quiet(400);
    env.check(env.messages_started == 1, "no hedge before the gap timer expires");
    repeat (3200) @(posedge env.ctl.clk);
    env.wait_quiet();
    env.check(env.messages_started == 2, "hedge after the gap timer declared the hole lost");
    env.send(1, single(1, 1002, 7, 0, 10));
    env.wait_quiet();
    env.check(env.messages_started == 2, "late copy of a lost number is a duplicate");
    env.check_state();
    env.reg_read(BTW_SESSION_STATE, value);
    env.check(value[1:0] == 1, "session live at the end");
  endtask

  // kill with a message held on the egress, then arm again
  task test_kill();
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    env.tcp.ready_percent = 0;
    env.send(0, single(0, 1000, 7, 0, 10));
    for (int i = 0; i < 2000 && env.messages_started == 0; i++) @(posedge env.ctl.clk);
    env.check(env.messages_started == 1, "hedge held on the egress before the kill");
    repeat (20) @(posedge env.ctl.clk);
    begin
      int unsigned args[8] = '{default: 0};
      int result;
      env.command(BTW_OP_KILL, args, 0, result);
    end
    env.tcp.ready_percent = 100;
    env.wait_quiet();
    env.check(env.aborts == 1 && env.commits == 0, $sformatf(
              "kill aborted the message (%0d aborts, %0d commits)", env.aborts, env.commits));
    env.check_state();
    env.arm();
    env.wait_quiet();
    env.check(env.commits == 1, "the hedge is sent again after arming");
    env.check_state();
  endtask

  // event queue thresholds: informational events stop at 48, critical ones at 64
  task test_evq();
    int started;
    setup(0);
    directed_tables();
    env.session_enable(0, 1000);
    env.arm();
    env.exact = 1;
    for (int i = 0; i < 60; i++) begin
      env.send(0, single(0, 1000 + i, 7, 0, 10));
      env.wait_quiet(100);
    end
    env.check(env.commits == 60, $sformatf("60 hedges committed (%0d)", env.commits));
    env.reg_check(BTW_EVQ_COUNT);
    env.reg_check(BTW_COUNTER0 + 4 * 68);

    for (int i = 0; i < 70; i++) env.send(0, single(0, 1060 + i, 11, 0, 1));
    env.wait_quiet();
    env.reg_check(BTW_EVQ_COUNT);
    env.reg_check(BTW_STATUS);
    started = env.messages_started;
    env.send(0, single(0, 1130, 7, 0, 10));
    env.wait_quiet();
    env.check(env.messages_started == started, "no hedge while the event queue has overflowed");

    env.drain_events();
    env.reg_check(BTW_STATUS);
    env.reg_write(BTW_STATUS_CLEAR, 32'h10);
    env.wait_quiet();
    env.check(env.messages_started == started + 1, "hedge after the overflow is cleared");
    env.check_state();
  endtask

  virtual task run(string name);
    case (name)
      "id": test_id();
      "smoke": test_smoke();
      "rounding": test_rounding();
      "rollback": test_rollback();
      "random_a": test_random_a();
      "reset": test_reset();
      "rx_faults": test_rx_faults();
      "gap": test_gap();
      "kill": test_kill();
      "evq": test_evq();
      default: env.check(0, $sformatf("unknown test %s", name));
    endcase
  endtask
endclass
