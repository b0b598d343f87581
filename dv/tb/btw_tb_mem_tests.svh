typedef struct {
  int und;
  int hedge_units;
} btw_tb_option_t;

class btw_tb_suite extends btw_tb_window_tests;
  localparam int OptUnitsCode = 39;
  localparam int OptWordTop = 54;
  localparam int PosWordTop = 119;
  localparam int LotWordTop = 171;

  btw_tb_option_t  options[int];
  longint unsigned seq;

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

  virtual task run(string name);
    case (name)
      "bitflip": test_bitflip();
      default:   super.run(name);
    endcase
  endtask
endclass
