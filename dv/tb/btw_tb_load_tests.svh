typedef enum int {
  BTW_TB_COPY_INTACT,
  BTW_TB_COPY_HEADER,
  BTW_TB_COPY_VERDICT
} btw_tb_copy_t;

class btw_tb_load_tests extends btw_tb_window_tests;
  localparam int HostWritePeriod = 4;
  localparam int SkewSmall = 24;
  localparam int SkewLarge = 96;

  // host writer of the load test
  btw_tb_rng host_pick;
  int        write_slips;
  int        write_longest;

  // datagrams whose copies both issue records, by the skew between them
  int        skew_same;
  int        skew_overlap;
  int        skew_apart;

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  // address and data together, so that every write takes the same cycles
  task write_direct(int unsigned addr, int unsigned data);
    virtual btw_tb_axil_if vif = env.host.vif;
    longint started = env.ctl.cycle;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int resp = -1;
    int expected;

    env.host.write_lock.get();
    vif.awaddr  = addr[11:0];
    vif.wdata   = data;
    vif.wstrb   = 4'(host_pick.below(16));
    vif.awvalid = 1'b1;
    vif.wvalid  = 1'b1;
    vif.bready  = 1'b1;
    for (int i = 0; i < env.host.timeout; i++) begin
      @(posedge env.ctl.clk);
      if (vif.bvalid === 1'b1) begin
        resp = int'(vif.bresp);
        break;
      end
      if (vif.awready === 1'b1) aw_done = 1'b1;
      if (vif.wready === 1'b1) w_done = 1'b1;
      @(negedge env.ctl.clk);
      vif.awvalid = !aw_done;
      vif.wvalid  = !w_done;
    end
    @(negedge env.ctl.clk);
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    env.host.write_lock.put();

    expected = btw_model_reg_write(int'(addr), int'(data));
    env.check(resp == expected, $sformatf(
              "write 0x%03x = 0x%08x: bresp %0d, expected %0d", addr, data, resp, expected));
    if (env.ctl.cycle - started > write_longest) write_longest = int'(env.ctl.cycle - started);
  endtask

  // one write in every slot of 4 cycles: event pops first, then commands and configuration
  task load_host_writer();
    longint slot;
    int step = 0;
    @(negedge env.ctl.clk);
    slot = env.ctl.cycle;
    while (!host_stop) begin
      while (env.ctl.cycle < slot) @(negedge env.ctl.clk);
      if (env.ctl.cycle > slot) write_slips++;
      slot = env.ctl.cycle + HostWritePeriod;
      if (pop_wanted) begin
        write_direct(BTW_EVQ_POP, 1);
        pop_wanted = 1'b0;
      end else begin
        // a hot option is written back with its own entry, so its order against the records
        // that meet it at the table port does not matter
        case (step % 12)
          0: write_direct(BTW_CMD_ARG0, hot_options[host_pick.below(4)]);
          1: write_direct(BTW_CMD_ARG0 + 4, 32'h8000_0000 | hot_und);
          2: write_direct(BTW_CMD_OP, BTW_OP_OPT_READ);
          3: write_direct(BTW_CMD_ARG0 + 8, env.reg_value(BTW_RESULT0 + 4));
          4: write_direct(BTW_CMD_OP, BTW_OP_OPT_WRITE);
          5: write_direct(BTW_CMD_ARG0, hot_und);
          6: write_direct(BTW_CMD_ARG0 + 4, btw_tb_uint_t'(host_pick.range(-200000, 200000)));
          7:
          write_direct(BTW_CMD_ARG0 + 8, env.reg_value(BTW_CMD_ARG0 + 4) >> 31 ? 32'hFFFF_FFFF : 0);
          8: write_direct(BTW_CMD_OP, BTW_OP_ADJUST);
          9: write_direct(BTW_CMD_OP, BTW_OP_EVALUATE);
          10: write_direct(BTW_SCRUB_INTERVAL, host_pick.range(0, 40));
          default: write_direct(host_pick.chance(50) ? BTW_CLORDID : BTW_GAP_TIMER, 1000000);
        endcase
        step++;
      end
      host_writes++;
    end
  endtask

  function btw_tb_frame load_copy(int line, btw_tb_datagram_t d, bit vlan, btw_tb_copy_t fate);
    btw_tb_frame f = new();
    f.build(vlan, line ? BTW_TB_IP_B : BTW_TB_IP_A, BTW_TB_PORT, BTW_TB_SESSION, d.first, d.records,
            1);
    case (fate)
      // dropped by the header checks, with its full length
      BTW_TB_COPY_HEADER: f.data[(vlan?18 : 14)+10] ^= 8'hFF;
      // its records are issued and rolled back at the verdict
      BTW_TB_COPY_VERDICT:
      if (env.rng.chance(50)) f.mac_error = 1'b1;
      else f.corrupt_payload();
      default: ;
    endcase
    return f;
  endfunction

  function int beats_of(btw_tb_frame f);
    return (f.data.size() + 7) / 8;
  endfunction

  function int next_skew();
    int size;
    int pick = env.rng.below(100);
    if (pick < 30) return 0;
    size = pick < 70 ? env.rng.range(1, SkewSmall) : env.rng.range(SkewSmall + 1, SkewLarge);
    return env.rng.chance(50) ? size : -size;
  endfunction

  // use case 4: both lines at full rate with 1- to 8-record datagrams mostly on one underlying,
  // line B's copies at a random skew from line A's, half the egress cycles refused and a host
  // write every 4 cycles
  task test_load(int datagrams = 4000);
    int unsigned opt_list[$];
    longint unsigned seq = 1 + env.rng.below(1 << 30);
    longint unsigned first = seq;
    longint time_a = 0;
    longint time_b = 0;
    longint busy = 0;
    int skew = 0;
    int issued[2] = '{0, 0};
    int unsigned value;
    int unsigned parked;
    int unsigned replayed;

    host_pick = new(env.rng.next64());
    env.wait_init();
    env.configure_lines();
    env.configure_template(128, 1);
    stress_tables(opt_list);
    env.session_enable(0, seq);
    env.arm();
    env.tcp.ready_percent = 50;

    host_stop = 1'b0;
    pop_wanted = 1'b0;
    fork
      load_host_writer();
      event_reader();
    join_none
    wait_lines_idle();

    for (int d = 0; d < datagrams; d++) begin
      btw_tb_datagram_t g;
      btw_tb_frame a;
      btw_tb_frame b;
      btw_tb_copy_t fate[2] = '{BTW_TB_COPY_INTACT, BTW_TB_COPY_INTACT};
      int count = env.rng.range(1, 8);
      bit vlan_a = env.rng.chance(20);
      bit vlan_b = env.rng.chance(70) ? vlan_a : env.rng.chance(20);

      g.first = seq;
      for (int r = 0; r < count; r++) begin
        int opt = env.rng.chance(80) ? hot_options[env.rng.below(4)] : opt_list[env.rng.below(16)];
        g.records.push_back('{opt: opt, side: env.rng.range(0, 1), qty: env.rng.range(1, 300)});
      end
      seq += count;

      // one line keeps every number intact; a single line resends a damaged copy at once
      case (env.rng.below(
          100
      ))
        0, 1, 2, 3, 4, 5: fate[0] = BTW_TB_COPY_HEADER;
        6, 7, 8, 9, 10, 11: fate[1] = BTW_TB_COPY_HEADER;
        12, 13, 14, 15: fate[0] = BTW_TB_COPY_VERDICT;
        16, 17, 18, 19: fate[1] = BTW_TB_COPY_VERDICT;
        default: ;
      endcase

      if (!env.line_b) begin
        if (fate[0] != BTW_TB_COPY_INTACT || fate[1] != BTW_TB_COPY_INTACT) begin
          btw_tb_copy_t damage = fate[0] != BTW_TB_COPY_INTACT ? fate[0] : fate[1];
          env.send(0, load_copy(0, g, vlan_a, damage));
          if (damage == BTW_TB_COPY_VERDICT) issued[0] += count;
        end
        env.send(0, load_copy(0, g, vlan_a, BTW_TB_COPY_INTACT));
        issued[0] += count;
        continue;
      end

      a = load_copy(0, g, vlan_a, fate[0]);
      b = load_copy(1, g, vlan_b, fate[1]);
      if (env.rng.chance(5)) begin
        int target = next_skew();
        if (target > time_b - time_a) b.idle_before = int'(target - (time_b - time_a));
        else a.idle_before = int'((time_b - time_a) - target);
      end
      time_a += a.idle_before + beats_of(a);
      time_b += b.idle_before + beats_of(b);
      busy += beats_of(a);
      skew = int'((time_b - beats_of(b)) - (time_a - beats_of(a)));
      if (fate[0] != BTW_TB_COPY_HEADER && fate[1] != BTW_TB_COPY_HEADER) begin
        if (skew == 0 && vlan_a == vlan_b) skew_same++;
        else if (skew < beats_of(a) && -skew < beats_of(b)) skew_overlap++;
        else skew_apart++;
      end
      env.send(0, a);
      env.send(1, b);
      for (int line = 0; line < 2; line++)
      if (fate[line] != BTW_TB_COPY_HEADER) issued[line] += count;
    end

    wait_lines_idle();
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

    // no record dropped: every copy that passed the header checks issued all its records
    for (int line = 0; line < (env.line_b ? 2 : 1); line++) begin
      counter_read(16 * line + 1, value);
      env.check(value == issued[line], $sformatf(
                "line %s issued %0d records, %0d sent", line ? "B" : "A", value, issued[line]));
    end

    // every number applied once, and every copy classified as the model does
    env.check(btw_model_session_next(0) == longint'(seq), $sformatf(
              "commit point %0d, expected %0d after %0d numbers from %0d",
              btw_model_session_next(
                  0
              ),
              seq,
              seq - first,
              first
              ));
    if (env.line_b) begin
      parked   = env.reg_value(BTW_COUNTER0 + 4 * BTW_CNT_WIN_PARKED);
      replayed = env.reg_value(BTW_COUNTER0 + 4 * BTW_CNT_WIN_REPLAYED);
      env.check(skew_same > 0 && skew_overlap > 0 && skew_apart > 0 && parked > 0 && replayed > 0,
                $sformatf(
                "skew: %0d datagrams in the same cycle, %0d overlapping, %0d apart; %0d copies parked, %0d replayed",
                skew_same,
                skew_overlap,
                skew_apart,
                parked,
                replayed
                ));
    end
    env.check(write_slips == 0, $sformatf(
              "%0d host writes missed their 4-cycle slot (longest write %0d cycles)",
              write_slips,
              write_longest
              ));
    env.check(host_writes > datagrams && env.commits > 0, $sformatf(
              "%0d host writes, %0d events read, %0d hedges", host_writes, host_events, env.commits
              ));
    env.check(events_peak < 48, $sformatf(
              "event queue peaked at %0d, below the informational limit", events_peak));
    $display("load: %0d numbers, %0d host writes (longest %0d cycles), %0d events read, peak %0d",
             seq - first, host_writes, write_longest, host_events, events_peak);
    if (env.line_b)
      $display(
          "load: lines busy %0d%% and %0d%%; skew same %0d, overlapping %0d, apart %0d; parked %0d, replayed %0d",
          100 * busy / time_a,
          100 * busy / time_b,
          skew_same,
          skew_overlap,
          skew_apart,
          parked,
          replayed
      );
  endtask

  virtual task run(string name);
    case (name)
      "load":  test_load();
      default: super.run(name);
    endcase
  endtask
endclass
