typedef struct {
  int und;
  int hedge_units;
} btw_tb_option_t;

class btw_tb_suite extends btw_tb_load_tests;
  localparam int OptUnitsCode = 39;
  localparam int OptWordTop = 54;
  localparam int PosWordTop = 119;
  localparam int LotWordTop = 171;
  localparam int OrderCodeTop = 72;
  localparam int QueueCodeTop = 14;
  localparam int QueueWordTop = 15;
  localparam int QueueSlots = 1024;
  localparam int UndBits = 10;
  localparam int EventWordTop = 143;
  localparam int EventSlots = 64;
  localparam int QueueOption = 300;
  localparam int HoleOption = 299;
  // options of the write-back race, and the units bit flipped
  localparam int Race = 500;
  localparam int Twin = 501;
  localparam int Busy = 502;
  localparam int RaceBit = 7;

  btw_tb_option_t  options[int];
  longint unsigned seq;

  // underlyings of the order queue tests, in queue order, over every row of both RAMs
  int              queue_unds   [8]  = '{1, 130, 260, 390, 520, 650, 780, 1023};
  int              queue_hedges [8];

  function new(btw_tb_env env, string cases);
    super.new(env, cases);
  endfunction

  task option(int opt, int und, int hedge_units);
    env.opt_write(opt, und, hedge_units);
    options[opt] = '{und: und, hedge_units: hedge_units};
  endtask

  task record(int opt, int side, int qty);
    env.send(0, single(0, seq++, opt, side, qty));
    env.wait_quiet();
  endtask

  task command1(int op, int unsigned arg);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0] = arg;
    env.command(op, args, 1, result);
  endtask

  // stored words, laid out as the specification gives them

  function void check_option_layout(int opt);
    logic [OptWordTop:0] word = env.mem.option_word(opt);
    env.check(
        word[31:0] == options[opt].hedge_units && word[49] == 1'b1 && word[48:39] == options[opt].und,
        $sformatf(
        "option %0d stored as units 0x%08x, valid %b, underlying %0d",
        opt,
        word[31:0],
        word[49],
        word[48:39]
        ));
  endfunction

  function void check_position_layout(int und);
    logic [127:0] word = env.mem.position_word(und);
    longint r = btw_model_pos_field(und, BTW_POS_F_R);
    longint n = btw_model_pos_field(und, BTW_POS_F_N);
    env.check(word[111:48] == r && word[47:0] == n[47:0], $sformatf(
              "position %0d stored as R 0x%016x N 0x%012x, model 0x%016x 0x%012x",
              und,
              word[111:48],
              word[47:0],
              r,
              n[47:0]
              ));
  endfunction

  function void check_lot_layout(int und);
    logic [255:0] word = env.mem.lot_word(und);
    logic [162:0] entry = {
      32'(btw_model_lot_field(und, BTW_LOT_F_INSTRUMENT)),
      32'(btw_model_lot_field(und, BTW_LOT_F_POS_CAP)),
      16'(btw_model_lot_field(und, BTW_LOT_F_ORDER_CAP)),
      32'(btw_model_lot_field(und, 3)),
      2'(btw_model_lot_field(und, 2)),
      33'(btw_model_lot_field(und, 1)),
      16'(btw_model_lot_field(und, BTW_LOT_F_LOT))
    };
    env.check(word[162:0] == entry, $sformatf(
              "lot entry %0d stored as 0x%041x, model 0x%041x", und, word[162:0], entry));
  endfunction

  // flips, told to the model as the number of flipped bits per code word

  function void flip_option(int opt, int bits[$]);
    int per_part[2] = '{0, 0};
    foreach (bits[i]) begin
      env.mem.option_flip(opt, bits[i]);
      per_part[bits[i]>=OptUnitsCode?BTW_OPT_PART_INDEX : BTW_OPT_PART_UNITS]++;
    end
    foreach (per_part[part])
    if (per_part[part] > 0) btw_model_fault(BTW_MEM_OPT, opt, part, per_part[part]);
  endfunction

  function void flip_position(int und, int bits[$]);
    foreach (bits[i]) env.mem.position_flip(und, bits[i]);
    btw_model_fault(BTW_MEM_POS, und, 0, bits.size());
  endfunction

  function void flip_lot(int und, int bits[$]);
    foreach (bits[i]) env.mem.lot_flip(und, bits[i]);
    btw_model_fault(BTW_MEM_LOT, und, 0, bits.size());
  endfunction

  task test_bitflip();
    int result;
    int hedges;
    longint saved_r;
    longint saved_n;
    logic [OptWordTop:0] stored;
    int unsigned args[8] = '{default: 0};
    int unds[3] = '{3, 500, 1023};
    int single_options[3] = '{5, 16383, 2047};

    setup(0);
    seq = 6000;
    option(5, 3, 32'h0001_8000);
    option(2047, 3, 32'h0001_0000);
    option(2048, 1023, 32'h0000_C000);
    option(9000, 500, 32'h0002_0000);
    option(16383, 1023, 32'h0000_C000);
    env.lot_write(3, 10, BTW_ROUND_NEAREST, 6, 100, 1000000, result);
    env.lot_write(500, 5, BTW_ROUND_ZERO, 5, 100, 1000000, result);
    env.lot_write(1023, 20, BTW_ROUND_AWAY, 20, 100, 1000000, result);
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    // stored layout at both ends of each array
    record(5, 0, 10);
    record(9000, 0, 10);
    record(16383, 1, 40);
    env.check_state();
    foreach (options[opt]) check_option_layout(opt);
    foreach (unds[i]) begin
      check_position_layout(unds[i]);
      check_lot_layout(unds[i]);
    end

    // option single flips are corrected, counted once per lookup and written back
    foreach (single_options[i]) begin
      int opt = single_options[i];
      int bits[$];
      case (i)
        0: bits = '{0};
        1: bits = '{OptWordTop};
        default: bits = '{OptUnitsCode - 1, OptUnitsCode};
      endcase
      stored = env.mem.option_word(opt);
      flip_option(opt, bits);
      record(opt, i == 1, 20);
      record(opt, 0, 20);
      env.check_state();
      env.check(env.mem.option_word(opt) == stored, $sformatf(
                "option %0d written back after the corrected lookup", opt));
    end

    // a double flip in the units word rejects, freezes the underlying and sends no hedge
    hedges = env.messages_of(3);
    flip_option(5, '{0, OptUnitsCode - 1});
    record(5, 0, 30);
    record(2047, 0, 30);
    env.check_state();
    env.check(env.messages_of(3) == hedges, "no hedge for the underlying frozen by its option");
    option(5, 3, 32'h0001_8000);
    command1(BTW_OP_UNFREEZE, 3);
    env.wait_quiet();
    env.check(env.messages_of(3) > hedges, "hedge after the host repaired the option and unfroze");
    record(5, 1, 30);
    env.check_state();

    // a double flip in the index word inhibits every hedge until the host clears the bit
    hedges = env.messages_started;
    flip_option(16383, '{OptUnitsCode, OptWordTop});
    record(16383, 0, 30);
    record(9000, 0, 10);
    env.check_state();
    env.check(env.messages_started == hedges, "no hedge while the option index is lost");
    option(16383, 1023, 32'h0000_C000);
    env.reg_write(BTW_STATUS_CLEAR, 32'h20);
    env.wait_quiet();
    env.check(env.messages_of(500) > 0 && env.messages_started > hedges,
              "held hedge sent after the status bit is cleared");
    env.check_state();

    // position words
    flip_position(1023, '{0});
    record(16383, 0, 40);
    env.check_state();
    check_position_layout(1023);
    flip_position(500, '{PosWordTop});
    command1(BTW_OP_EVALUATE, 500);
    env.wait_quiet();
    env.check_state();
    check_position_layout(500);

    saved_r = btw_model_pos_field(500, BTW_POS_F_R);
    saved_n = btw_model_pos_field(500, BTW_POS_F_N);
    hedges  = env.messages_of(500);
    flip_position(500, '{0, PosWordTop});
    command1(BTW_OP_EVALUATE, 500);
    env.wait_quiet();
    record(9000, 0, 10);
    env.check_state();
    env.check(env.messages_of(500) == hedges, "no hedge for the underlying with a lost position");
    // the host puts back the old position plus the fill applied while it was lost
    saved_r += 64'd20 << 16;
    args[0] = 500;
    args[1] = saved_r[31:0];
    args[2] = saved_r[63:32];
    args[3] = saved_n[31:0];
    args[4] = saved_n[47:32];
    env.command(BTW_OP_POS_WRITE, args, 5, result);
    command1(BTW_OP_UNFREEZE, 500);
    env.wait_quiet();
    env.check(env.messages_of(500) > hedges, "hedge after the position was restored");
    env.check_state();

    // lot words
    flip_lot(3, '{0});
    record(2047, 0, 25);
    env.check_state();
    check_lot_layout(3);
    flip_lot(1023, '{LotWordTop});
    record(16383, 1, 40);
    env.check_state();
    check_lot_layout(1023);

    hedges = env.messages_of(1023);
    flip_lot(1023, '{0, LotWordTop});
    record(16383, 1, 40);
    env.check_state();
    env.check(env.messages_of(1023) == hedges, "no hedge for the underlying with a lost lot entry");
    command1(BTW_OP_LOT_READ, 1023);
    env.lot_write(1023, 20, BTW_ROUND_AWAY, 20, 100, 1000000, result);
    command1(BTW_OP_UNFREEZE, 1023);
    env.wait_quiet();
    env.check(env.messages_of(1023) > hedges, "hedge after the lot entry was restored");
    env.check_state();

    // the scrubber corrects single flips in entries that no record reads
    begin
      int scrubbed[4] = '{100, 6000, 12000, 16000};
      int bits[4] = '{3, 50, 20, 45};
      logic [OptWordTop:0] words[4];
      foreach (scrubbed[i]) begin
        words[i] = env.mem.option_word(scrubbed[i]);
        flip_option(scrubbed[i], '{bits[i]});
      end
      env.reg_write(BTW_SCRUB_INTERVAL, 1);
      repeat (40000) @(posedge env.ctl.clk);
      env.reg_write(BTW_SCRUB_INTERVAL, 0);
      btw_model_scrub_pass();
      env.check_state();
      foreach (scrubbed[i])
      env.check(env.mem.option_word(scrubbed[i]) == words[i], $sformatf(
                "scrubber wrote option %0d back", scrubbed[i]));
    end
  endtask

  // order queue: a hole holds the orders while their words are damaged

  task queue_setup();
    int result;
    setup(0);
    seq = 20000;
    foreach (queue_unds[i]) begin
      option(QueueOption + i, queue_unds[i], 32'h0001_0000);
      env.lot_write(queue_unds[i], 10, BTW_ROUND_ZERO, 10, 100, 1000000, result);
    end
    // no lot entry, so the records that open and close the hole order nothing
    option(HoleOption, 900, 32'h0001_0000);
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;
  endtask

  task queue_orders();
    int started = env.messages_started;
    env.send(0, single(0, seq + 1, HoleOption, 0, 5));
    foreach (queue_unds[i]) env.send(0, single(0, seq + 2 + i, QueueOption + i, 0, 20));
    env.wait_quiet();
    env.check(env.messages_started == started, "no order starts while the session has a hole");
    foreach (queue_unds[i]) queue_hedges[i] = env.messages_of(queue_unds[i]);
  endtask

  // a rebuild of the queue sweeps every underlying before the last ones start
  task close_hole(int idle_cycles = 300);
    env.send(0, single(0, seq, HoleOption, 0, 5));
    seq += 2 + $size(queue_unds);
    env.wait_quiet(idle_cycles);
  endtask

  task check_queue_hedges(int expected[8], string what);
    foreach (queue_unds[i])
      env.check(env.messages_of(queue_unds[i]) - queue_hedges[i] == expected[i], $sformatf(
                "%s: %0d hedges for underlying %0d, expected %0d",
                what,
                env.messages_of(
                    queue_unds[i]
                ) - queue_hedges[i],
                queue_unds[i],
                expected[i]
                ));
  endtask

  function void flip_order(int und, int bits[$]);
    foreach (bits[i]) env.mem.order_flip(und, bits[i]);
    btw_model_ecc_expect(bits.size() > 1 ? BTW_CNT_ECC_ORD_UNCORR : BTW_CNT_ECC_ORD_CORR, 1);
  endfunction

  // every slot that names the underlying is flipped; the slots outside the queue are written
  // again before they are read
  function void flip_queue(int und, int bits[$]);
    int hits = 0;
    for (int slot = 0; slot < QueueSlots; slot++) begin
      logic [QueueWordTop:0] word = env.mem.fifo_word(slot);
      if (word[UndBits-1:0] != und) continue;
      foreach (bits[i]) env.mem.fifo_flip(slot, bits[i]);
      hits++;
    end
    env.check(hits > 0, $sformatf("underlying %0d found in the queue RAM", und));
    if (bits.size() > 1) btw_model_queue_lost();
    else btw_model_ecc_expect(BTW_CNT_ECC_ORD_CORR, 1);
  endfunction

  task test_bitflip_queue();
    queue_setup();

    // single flips at both ends of order words and queue words are corrected
    queue_orders();
    flip_order(queue_unds[4], '{0});
    flip_order(queue_unds[5], '{OrderCodeTop});
    flip_queue(queue_unds[6], '{0});
    flip_queue(queue_unds[7], '{QueueCodeTop});
    close_hole();
    check_queue_hedges('{1, 1, 1, 1, 1, 1, 1, 1}, "single flips");
    env.check_state();

    // an uncorrectable order word drops its order; the default build queues it again at the
    // next decision, the slim build evaluates the underlying in its place
    queue_orders();
    flip_order(queue_unds[4], '{0, 1});
    flip_order(queue_unds[5], '{OrderCodeTop - 1, OrderCodeTop});
    close_hole();
    check_queue_hedges('{1, 1, 1, 1, !env.coalesce, !env.coalesce, 1, 1},
                       "double flips in order words");
    command1(BTW_OP_EVALUATE, queue_unds[4]);
    command1(BTW_OP_EVALUATE, queue_unds[5]);
    env.wait_quiet();
    check_queue_hedges('{1, 1, 1, 1, 1, 1, 1, 1}, "evaluation after the dropped orders");
    env.check_state();
  endtask

  // an uncorrectable queue word rebuilds the queue, and every waiting order starts once
  task test_bitflip_fifo();
    queue_setup();
    for (int round = 0; round < 2; round++) begin
      queue_orders();
      if (round == 0) flip_queue(queue_unds[4], '{0, 1});
      else flip_queue(queue_unds[5], '{QueueCodeTop - 1, QueueCodeTop});
      close_hole(2000);
      check_queue_hedges('{1, 1, 1, 1, 1, 1, 1, 1}, "orders after a lost queue word");
      env.check_state();
    end
  endtask

  // event queue: the low code word holds the first two event words, so an event is found in
  // the RAM by them

  function int event_slot(int index);
    logic [63:0] low = {
      btw_tb_uint_t'(btw_model_evt_word(index, 1)), btw_tb_uint_t'(btw_model_evt_word(index, 0))
    };
    int slot = -1;
    int hits = 0;
    for (int address = 0; address < EventSlots; address++) begin
      logic [EventWordTop:0] word = env.mem.event_word(address);
      if (word[63:0] != low) continue;
      slot = address;
      hits++;
    end
    env.check(hits == 1, $sformatf("event %0d found once in the event queue RAM (%0d)", index, hits
              ));
    return slot;
  endfunction

  // the damaged events keep their place and are popped; their words are not checked
  task drain_damaged(int first, int last);
    int unsigned count;
    int unsigned w[4];
    env.reg_check(BTW_EVQ_COUNT);
    for (int i = 0; i < 200 && btw_model_evt_pending() > 0; i++) begin
      for (int k = 0; k < 4; k++) env.reg_read(BTW_EVQ_W0 + 4 * k, w[k]);
      if (i >= first && i <= last)
        void'(btw_model_evt_match(
            btw_model_evt_word(
                0, 0
            ),
            btw_model_evt_word(
                0, 1
            ),
            btw_model_evt_word(
                0, 2
            ),
            btw_model_evt_word(
                0, 3)
        ));
      else
        env.check(btw_model_evt_match(int'(w[0]), int'(w[1]), int'(w[2]), int'(w[3])) != 0,
                  $sformatf("event %0d: %08x %08x %08x %08x", i, w[0], w[1], w[2], w[3]));
      env.reg_write(BTW_EVQ_POP, 1);
    end
    env.reg_read(BTW_EVQ_COUNT, count);
    env.check(count == 0, $sformatf("event queue drained, %0d left", count));
  endtask

  task test_bitflip_events();
    setup(0);
    directed_tables();
    seq = 30000;
    env.session_enable(0, seq);
    env.arm();
    env.exact = 1;

    for (int round = 0; round < 2; round++) begin
      btw_tb_record_t records[$];
      int slots[2];

      // records of unknown option ids raise one event each, and the third on reach the RAM
      for (int r = 0; r < 8; r++) records.push_back('{opt: 16384 + r, side: 0, qty: 1 + r});
      env.send(0, feed_frame(0, seq, records));
      seq += records.size();
      env.wait_quiet();
      env.reg_check(BTW_EVQ_COUNT);
      slots[0] = event_slot(4);
      slots[1] = event_slot(5);
      if (slots[0] < 0 || slots[1] < 0) begin
        env.drain_events();
        continue;
      end

      // both code words, at the ends of the word
      if (round == 0) begin
        env.mem.event_flip(slots[0], 0);
        env.mem.event_flip(slots[1], EventWordTop);
        btw_model_ecc_expect(BTW_CNT_ECC_EVQ_CORR, 2);
        env.check_state();
      end else begin
        env.mem.event_flip(slots[0], 0);
        env.mem.event_flip(slots[0], 1);
        env.mem.event_flip(slots[1], EventWordTop - 1);
        env.mem.event_flip(slots[1], EventWordTop);
        btw_model_ecc_expect(BTW_CNT_ECC_EVQ_UNCORR, 2);
        drain_damaged(4, 5);
        env.check_state();
      end
    end

    // damaged events leave hedging as it was
    env.send(0, single(0, seq++, 7, 0, 10));
    env.wait_quiet();
    env.check(env.commits == 1, $sformatf("hedge after the damaged events (%0d)", env.commits));
    env.check_state();
  endtask

  // a host write of an option whose corrected word waits for the table port: swept around
  // the lookup, the entry always ends as the host wrote it

  task test_opt_writeback();
    int unsigned old_units = 32'h0002_4000;
    int unsigned new_units = 32'hFFFD_8000;
    int met_flip = 0;
    int met_write = 0;

    setup(0);
    seq = 14000;
    host_pick = new(env.rng.next64());
    // underlying 9 has no lot entry, so no order follows
    option(Twin, 9, new_units);
    option(Busy, 9, 32'h0000_8000);
    env.session_enable(0, seq);

    for (int lead = -24; lead <= 8; lead++) begin
      btw_tb_record_t records[$];
      btw_tb_frame f;
      int unsigned corrected;
      int unsigned corrected_after;
      int expected;
      int model_step;
      logic [OptWordTop:0] word;

      option(Race, 9, old_units);
      env.wait_quiet(50);
      flip_option(Race, '{RaceBit});
      counter_read(BTW_CNT_ECC_OPT_CORR, corrected);
      void'(btw_model_reg_read(BTW_COUNTER0 + 4 * BTW_CNT_ECC_OPT_CORR, expected));
      env.reg_write(BTW_CMD_ARG0, Race);
      env.reg_write(BTW_CMD_ARG0 + 4, 32'h8000_0009);
      env.reg_write(BTW_CMD_ARG0 + 8, new_units);

      // the frame fails, so its fills leave no residual whichever entry they used
      records.push_back('{opt: Race, side: 0, qty: 100});
      for (int r = 1; r < 8; r++) records.push_back('{opt: Busy, side: r % 2, qty: 10 + r});
      f = feed_frame(0, seq, records);
      f.mac_error = 1'b1;
      seq += records.size();
      while (!env.mac[0].idle()) @(posedge env.ctl.clk);
      f.idle_before = lead > 0 ? lead : 0;
      env.send(0, f);
      repeat (lead > 0 ? 0 : -lead) @(negedge env.ctl.clk);
      write_direct(BTW_CMD_OP, BTW_OP_OPT_WRITE);
      env.wait_quiet(100);

      // the lookup met the flipped word or the host's entry; the order of the two is free
      counter_read(BTW_CNT_ECC_OPT_CORR, corrected_after);
      void'(btw_model_reg_read(BTW_COUNTER0 + 4 * BTW_CNT_ECC_OPT_CORR, model_step));
      model_step -= expected;
      env.check(corrected_after - corrected <= 1, $sformatf(
                "host write %0d cycles from the frame: %0d corrections counted, at most 1",
                lead,
                corrected_after - corrected
                ));
      if (corrected_after - corrected == 1) met_flip++;
      else met_write++;
      btw_model_ecc_expect(BTW_CNT_ECC_OPT_CORR, int'(corrected_after - corrected) - model_step);
      options[Race] = '{und: 9, hedge_units: new_units};
      check_option_layout(Race);

      word = env.mem.option_word(Race);
      env.check(word == env.mem.option_word(Twin), $sformatf(
                "host write %0d cycles from the frame: option stored as 0x%014x, the host's entry is 0x%014x",
                lead,
                word,
                env.mem.option_word(
                    Twin
                )
                ));
      command1(BTW_OP_OPT_READ, Race);
      env.send(0, single(0, seq++, Race, 0, 10));
      env.wait_quiet();
      env.check_state();
    end
    $display(
        "opt_writeback: the lookup met the flipped word %0d times and the host's entry %0d times",
        met_flip, met_write);
    env.check(
        met_flip > 0 && met_write > 0, $sformatf(
        "the sweep put the host write on both sides of the lookup (%0d, %0d)", met_flip, met_write
        ));
  endtask

  virtual task run(string name);
    case (name)
      "bitflip": test_bitflip();
      "bitflip_queue": test_bitflip_queue();
      "bitflip_fifo": test_bitflip_fifo();
      "bitflip_events": test_bitflip_events();
      "opt_writeback": test_opt_writeback();
      default: super.run(name);
    endcase
  endtask
endclass
