module tb;
  import btw_pkg::*;

  localparam int RowDepth = 256;
  localparam longint RecipScale = 64'd1 << 32;
  localparam longint FracScale = 64'd1 << FracBits;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  btw_op_if op ();
  btw_dec_if dec ();
  btw_host_if host ();
  btw_evt_if evt ();
  logic init_busy;
  logic corr_inc;
  logic uncorr_inc;

  btw_lot_round u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .op        (op),
      .dec       (dec),
      .host      (host),
      .evt       (evt),
      .init_busy (init_busy),
      .corr_inc  (corr_inc),
      .uncorr_inc(uncorr_inc)
  );

  // Verible cannot parse the field name units, so the structs that carry it
  // are read and written through views with the same layout.
  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    logic                              order;
    logic                              sell;
    logic [LotWidth-1:0]               lots;
    logic [OrderQtyWidth-1:0]          qty;
    logic signed [OrderUnitsWidth-1:0] amount;
    logic [InstrWidth-1:0]             instrument;
    logic [StartCountWidth-1:0]        start_count;
  } decision_view_t;

  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    btw_pos_entry_t                    pos;
    logic signed [OrderUnitsWidth-1:0] amount;
    btw_freeze_e                       freeze;
  } late_view_t;

  typedef struct packed {
    logic [UndWidth-1:0]               und;
    logic signed [OrderUnitsWidth-1:0] amount;
  } inflight_view_t;

  typedef struct {
    btw_op_kind_e    kind;
    int              und;
    btw_lot_entry_t  lot;
    btw_lot_reject_e reject;
    longint          residual;
    longint          net;
    longint          amount;
    btw_freeze_e     freeze;
    // bits flipped in the array when this idle slot is issued
    int              flip_first;
    int              flip_second;
    // takes its entry from an op just ahead, so it does not meet a flip
    bit              shadowed;
    // meets a flip whose fix finds no free write-back slot
    bit              unfixed;
  } test_op_t;

  typedef struct {
    longint         cycle;
    decision_view_t decision;
    logic           rsp_valid;
    btw_host_rsp_t  rsp;
  } expected_t;

  longint cycle;

  // results
  int passed;
  int failed;
  int decisions_checked;
  int orders_seen;

  // Messages are formatted only on failure, which keeps the sweep fast.
  function automatic bit check(input bit ok);
    if (ok) passed++;
    else failed++;
    return ok;
  endfunction

  // per-cycle invariants count only their failures
  function automatic bit holds(input bit ok);
    if (!ok) failed++;
    return ok;
  endfunction

  function automatic void report(input string what);
    if (failed <= 20) $display("mismatch in cycle %0d: %s", cycle, what);
  endfunction

  // reference state
  btw_lot_entry_t model_entry[NumUnderlyings];
  bit model_frozen[NumUnderlyings];
  int model_flip[NumUnderlyings];  // 0 none, 1 single, 2 double
  bit model_inflight_valid;
  int model_inflight_und;
  longint model_inflight_amount;
  int model_start_count;
  int model_corr;
  int model_uncorr;
  int model_clears;
  int seen_corr;
  int seen_uncorr;
  expected_t expected_q[$];
  btw_event_t expected_events[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void model_reset();
    for (int i = 0; i < NumUnderlyings; i++) model_frozen[i] = 1'b0;
    model_inflight_valid = 1'b0;
    model_start_count = 0;
    model_clears = 0;
    expected_q.delete();
    expected_events.delete();
  endfunction

  function automatic btw_lot_entry_t make_entry(input int lot, input btw_round_e mode,
                                                input longint band, input int order_cap,
                                                input longint pos_cap, input int instrument);
    btw_lot_entry_t entry;
    entry.lot = LotWidth'(lot);
    entry.recip = lot == 0 ? '0 : RecipWidth'(RecipScale / longint'(lot));
    entry.mode = mode;
    entry.band = BandWidth'(band);
    entry.order_cap = OrderCapWidth'(order_cap);
    entry.pos_cap = PosCapWidth'(pos_cap);
    entry.instrument = InstrWidth'(instrument);
    return entry;
  endfunction

  // the decision rule, worked with plain division
  function automatic decision_view_t model_decide(
      input test_op_t op_in, input btw_lot_entry_t entry, input bit hold, input longint inflight);
    decision_view_t result;
    logic signed [79:0] residual_wide;
    logic signed [79:0] inflight_wide;
    logic signed [79:0] effective;
    logic [79:0] magnitude;
    logic [79:0] band_scaled;
    longint lot;
    longint limit;
    longint dividend;
    longint fraction;
    longint quotient;
    longint remainder;
    longint lots;
    longint sigma;
    longint room;
    longint cap_lots;
    longint chosen;
    bit sell;

    result = '0;
    result.kind = op_in.kind;
    result.und = UndWidth'(op_in.und);
    result.instrument = entry.instrument;
    result.start_count = StartCountWidth'(model_start_count);
    lot = longint'(entry.lot);
    if (hold || lot == 0) return result;

    residual_wide = op_in.residual;
    inflight_wide = inflight;
    effective = residual_wide - inflight_wide * 80'sd65536;
    sell = effective > 0;
    magnitude = sell ? effective : -effective;
    band_scaled = 80'(entry.band) * 80'd65536;
    if (magnitude < band_scaled) return result;

    limit = lot * 65536;
    if ((magnitude >> 16) >= 80'(limit)) begin
      dividend = limit;
      fraction = 0;
    end else begin
      dividend = longint'(magnitude >> 16);
      fraction = longint'(magnitude & 80'hffff);
    end
    quotient = dividend / lot;
    remainder = dividend % lot;
    lots = quotient;
    if (entry.mode == ROUND_NEAREST && 2 * (remainder * 65536 + fraction) >= lot * 65536) begin
      lots = quotient + 1;
    end
    if (entry.mode == ROUND_AWAY && (remainder != 0 || fraction != 0)) lots = quotient + 1;

    sigma = sell ? 1 : -1;
    room  = longint'(entry.pos_cap) - sigma * (op_in.net + inflight);
    if (room <= 0) cap_lots = 0;
    else cap_lots = (room < limit ? room : limit) / lot;

    chosen = lots;
    if (longint'(entry.order_cap) < chosen) chosen = longint'(entry.order_cap);
    if (cap_lots < chosen) chosen = cap_lots;
    if (chosen == 0) return result;

    result.order = 1'b1;
    result.sell = sell;
    result.lots = LotWidth'(chosen);
    result.qty = OrderQtyWidth'(chosen * lot);
    result.amount = OrderUnitsWidth'(sigma * chosen * lot);
    return result;
  endfunction

  function automatic btw_event_t frozen_event(input int und, input btw_freeze_e reason);
    btw_event_t event_data;
    event_data = '0;
    event_data.w0 = {EVT_FROZEN, reason, 10'd0, UndWidth'(und)};
    return event_data;
  endfunction

  // an op passing stage 1
  function automatic void model_stage_1(input test_op_t op_in);
    expected_t expected;
    btw_lot_entry_t entry;
    bit reads;
    bit lost;
    bit frozen_after;
    bit ends_order;
    longint inflight;
    int und;

    und   = op_in.und;
    reads = 1'b1;
    lost  = 1'b0;
    if (op_in.kind == OP_CLEAR) begin
      model_entry[und] = '0;
      model_flip[und] = 0;
      reads = 1'b0;
    end else if (op_in.kind == OP_LOT_WRITE && op_in.reject == LOT_REJ_NONE) begin
      model_entry[und] = op_in.lot;
      model_flip[und] = 0;
      reads = 1'b0;
    end
    if (op_in.shadowed) reads = 1'b0;
    if (reads && model_flip[und] == 1) model_corr++;
    if (reads && model_flip[und] == 2) begin
      model_uncorr++;
      model_entry[und] = '0;
      lost = 1'b1;
    end
    if (reads && !op_in.unfixed) model_flip[und] = 0;
    entry = model_entry[und];

    frozen_after = op_in.freeze != FRZ_NONE || lost
        || (model_frozen[und] && op_in.kind != OP_UNFREEZE && op_in.kind != OP_CLEAR);
    model_frozen[und] = frozen_after;

    if (op_in.freeze != FRZ_NONE) expected_events.push_back(frozen_event(und, op_in.freeze));
    if (lost) expected_events.push_back(frozen_event(und, FRZ_LOT_ECC));
    if (op_in.kind == OP_LOT_WRITE && op_in.reject != LOT_REJ_NONE) begin
      btw_event_t event_data;
      event_data.w0 = {EVT_LOT_REJECTED, op_in.reject, 10'd0, UndWidth'(und)};
      event_data.w1 = 32'(op_in.lot.lot);
      event_data.w2 = op_in.lot.recip[31:0];
      event_data.w3 = op_in.lot.band;
      expected_events.push_back(event_data);
    end

    ends_order = op_in.kind == OP_COMMIT || op_in.kind == OP_ABORT;
    inflight = model_inflight_valid && model_inflight_und == und && !ends_order ?
        model_inflight_amount : 0;

    expected.cycle = cycle + LotLatency;
    expected.decision =
        model_decide(op_in, entry, frozen_after || op_in.kind == OP_CLEAR, inflight);
    expected.rsp_valid = op_in.kind inside {OP_ADJUST, OP_IOC, OP_POS_WRITE, OP_POS_READ,
        OP_LOT_WRITE, OP_LOT_READ, OP_UNFREEZE, OP_EVAL};
    expected.rsp.kind = op_in.kind;
    expected.rsp.und = UndWidth'(und);
    expected.rsp.result = op_in.kind == OP_LOT_WRITE && op_in.reject != LOT_REJ_NONE ?
        RES_REJECTED : RES_OK;
    expected.rsp.pos.residual = op_in.residual;
    expected.rsp.pos.net_hedge = NetHedgeWidth'(op_in.net);
    expected.rsp.frozen = frozen_after;
    expected.rsp.lot = entry;
    expected_q.push_back(expected);

    if (ends_order) model_inflight_valid = 1'b0;
  endfunction

  // outputs of the current cycle
  function automatic void check_outputs();
    decision_view_t decided;

    decided = decision_view_t'(dec.decision);
    if (dec.valid) begin
      if (expected_q.size() == 0) begin
        if (!check(1'b0)) report($sformatf("decision for und %0d without an op", decided.und));
      end else begin
        expected_t expected;
        expected = expected_q.pop_front();
        if (!check(expected.cycle == cycle))
          report(
              $sformatf(
              "decision for und %0d in cycle %0d, expected %0d", decided.und, cycle, expected.cycle
              ));
        if (!check(decided == expected.decision))
          report($sformatf(
                 "decision und %0d kind %0d: order %0d sell %0d lots %0d qty %0d v %0d ins %0h sc %0d, expected order %0d sell %0d lots %0d qty %0d v %0d ins %0h sc %0d",
                 decided.und,
                 decided.kind,
                 decided.order,
                 decided.sell,
                 decided.lots,
                 decided.qty,
                 longint'(decided.amount),
                 decided.instrument,
                 decided.start_count,
                 expected.decision.order,
                 expected.decision.sell,
                 expected.decision.lots,
                 expected.decision.qty,
                 longint'(expected.decision.amount),
                 expected.decision.instrument,
                 expected.decision.start_count
                 ));
        if (!check(host.rsp_valid == expected.rsp_valid))
          report($sformatf("rsp_valid %0d for kind %0d", host.rsp_valid, decided.kind));
        if (expected.rsp_valid) begin
          if (!check(host.rsp == expected.rsp))
            report($sformatf(
                   "host response for und %0d kind %0d: result %0d frozen %0d lot %0d, expected %0d %0d %0d",
                   decided.und,
                   decided.kind,
                   host.rsp.result,
                   host.rsp.frozen,
                   host.rsp.lot.lot,
                   expected.rsp.result,
                   expected.rsp.frozen,
                   expected.rsp.lot.lot
                   ));
        end
        decisions_checked++;
        if (decided.order) orders_seen++;
      end
    end else begin
      if (!holds(!host.rsp_valid)) report("host response without a decision");
      if (expected_q.size() != 0 && expected_q[0].cycle <= cycle) begin
        if (!check(1'b0))
          report($sformatf("no decision in cycle %0d for und %0d", cycle, expected_q[0].decision.und
                 ));
        void'(expected_q.pop_front());
      end
    end

    if (evt.valid) begin
      if (expected_events.size() == 0) begin
        if (!check(1'b0)) report($sformatf("unexpected event %h", evt.event_data));
      end else begin
        btw_event_t expected_event;
        expected_event = expected_events.pop_front();
        if (!check(evt.event_data == expected_event))
          report($sformatf("event %h, expected %h", evt.event_data, expected_event));
      end
    end

    if (corr_inc) seen_corr++;
    if (uncorr_inc) seen_uncorr++;
    if (!holds(dec.inflight_busy == model_inflight_valid))
      report($sformatf("inflight_busy %0d in cycle %0d", dec.inflight_busy, cycle));
    if (!holds(init_busy == (model_clears < NumUnderlyings)))
      report($sformatf("init_busy %0d after %0d clears", init_busy, model_clears));
  endfunction

  // op driver
  test_op_t issue_q[$];
  test_op_t late_pipe[PosLatency];
  bit late_pipe_valid[PosLatency];
  bit late_pipe_flip[PosLatency];

  // in-flight orders started by the testbench
  int start_percent;
  bit order_open;
  bit end_sent;
  int end_delay;
  int order_unds[$];

  function automatic void drive_idle();
    op.early_valid = 1'b0;
    op.early = '0;
    op.late_valid = 1'b0;
    op.late = '0;
    dec.inflight_set = 1'b0;
    dec.inflight = '0;
  endfunction

  function automatic void drive_cycle();
    test_op_t now;
    bit now_valid;
    late_view_t late;

    now_valid = 1'b0;
    if (order_open && !end_sent && end_delay == 0) begin
      now.kind = $urandom_range(3) == 0 ? OP_ABORT : OP_COMMIT;
      now.und = model_inflight_und;
      now.lot = '0;
      now.reject = LOT_REJ_NONE;
      now.residual = {$urandom, $urandom};
      now.net = longint'($signed(NetHedgeWidth'({$urandom, $urandom})));
      now.amount = model_inflight_amount;
      now.freeze = FRZ_NONE;
      now.flip_first = -1;
      now.flip_second = -1;
      now.shadowed = 1'b0;
      now.unfixed = 1'b0;
      now_valid = 1'b1;
      end_sent = 1'b1;
    end else if (issue_q.size() != 0) begin
      now = issue_q.pop_front();
      now_valid = now.kind != OP_NONE;
    end
    if (order_open && !end_sent && end_delay > 0) end_delay--;
    if (!now_valid && now.flip_first >= 0) flip_word(now.und, now.flip_first, now.flip_second);

    op.early_valid = now_valid;
    op.early.kind = now_valid ? now.kind : OP_NONE;
    op.early.und = UndWidth'(now.und);
    op.early.lot = now.lot;
    op.early.lot_reject = now.reject;
    if (now_valid && now.kind == OP_CLEAR) model_clears++;

    // the op issued PosLatency cycles ago, or a flip made then
    if (late_pipe_flip[PosLatency-1]) begin
      model_flip[late_pipe[PosLatency-1].und] = late_pipe[PosLatency-1].flip_second >= 0 ? 2 : 1;
    end
    late = '0;
    if (late_pipe_valid[PosLatency-1]) begin
      test_op_t old;
      old = late_pipe[PosLatency-1];
      late.kind = old.kind;
      late.und = UndWidth'(old.und);
      late.pos.residual = old.residual;
      late.pos.net_hedge = NetHedgeWidth'(old.net);
      late.amount = OrderUnitsWidth'(old.amount);
      late.freeze = old.freeze;
      model_stage_1(old);
      if (old.kind == OP_COMMIT || old.kind == OP_ABORT) order_open = 1'b0;
    end
    op.late_valid = late_pipe_valid[PosLatency-1];
    op.late = btw_op_late_t'(late);

    for (int i = PosLatency - 1; i > 0; i--) begin
      late_pipe[i] = late_pipe[i-1];
      late_pipe_valid[i] = late_pipe_valid[i-1];
      late_pipe_flip[i] = late_pipe_flip[i-1];
    end
    late_pipe[0] = now;
    late_pipe_valid[0] = now_valid;
    late_pipe_flip[0] = !now_valid && now.flip_first >= 0;

    // start an order
    dec.inflight_set = 1'b0;
    if (!dec.inflight_busy && !order_open && order_unds.size() != 0 && $urandom_range(
            99
        ) < start_percent) begin
      inflight_view_t started;
      started.und = UndWidth'(order_unds[$urandom_range(order_unds.size()-1)]);
      started.amount = OrderUnitsWidth'(longint'($signed($urandom)) >>> $urandom_range(31));
      if (started.amount == 0) started.amount = 1;
      dec.inflight_set = 1'b1;
      dec.inflight = btw_inflight_t'(started);
      model_inflight_valid = 1'b1;
      model_inflight_und = int'(started.und);
      model_inflight_amount = longint'(started.amount);
      model_start_count = (model_start_count + 1) % (1 << StartCountWidth);
      order_open = 1'b1;
      end_sent = 1'b0;
      end_delay = $urandom_range(40);
    end
  endfunction

  // Reset is driven here as well, so that the first op after it goes out in
  // the cycle in which rst_n is first sampled high.
  int reset_cycles;

  initial
    forever begin
      @(negedge clk);
      if (reset_cycles > 0) begin
        rst_n = 1'b0;
        drive_idle();
        for (int i = 0; i < PosLatency; i++) late_pipe_valid[i] = 1'b0;
        order_open = 1'b0;
        end_sent   = 1'b0;
        model_reset();
        reset_cycles--;
      end else begin
        rst_n = 1'b1;
        check_outputs();
        drive_cycle();
      end
    end

  task automatic send(input test_op_t op_in);
    while (issue_q.size() >= 64) @(negedge clk);
    issue_q.push_back(op_in);
  endtask

  task automatic idle(input int cycles);
    test_op_t gap;
    gap.kind = OP_NONE;
    gap.und = 0;
    gap.lot = '0;
    gap.reject = LOT_REJ_NONE;
    gap.residual = 0;
    gap.net = 0;
    gap.amount = 0;
    gap.freeze = FRZ_NONE;
    gap.flip_first = -1;
    gap.flip_second = -1;
    gap.shadowed = 1'b0;
    gap.unfixed = 1'b0;
    for (int i = 0; i < cycles; i++) send(gap);
  endtask

  // wait until every op has its decision and the write-back slots are empty
  task automatic drain();
    int saved_percent;
    saved_percent = start_percent;
    start_percent = 0;
    while (issue_q.size() != 0 || order_open) @(negedge clk);
    repeat (LotLatency + PosLatency + 8) @(negedge clk);
    start_percent = saved_percent;
    if (!check(expected_q.size() == 0)) report("decisions missing after drain");
    if (!check(expected_events.size() == 0))
      report($sformatf("%0d events missing after drain", expected_events.size()));
    if (!check(seen_corr == model_corr))
      report($sformatf("corr_inc pulses %0d, expected %0d", seen_corr, model_corr));
    if (!check(seen_uncorr == model_uncorr))
      report($sformatf("uncorr_inc pulses %0d, expected %0d", seen_uncorr, model_uncorr));
  endtask

  function automatic test_op_t make_op(input btw_op_kind_e kind, input int und,
                                       input longint residual, input longint net);
    test_op_t result;
    result.kind = kind;
    result.und = und;
    result.lot = '0;
    result.reject = LOT_REJ_NONE;
    result.residual = residual;
    result.net = net;
    result.amount = 0;
    result.freeze = FRZ_NONE;
    result.flip_first = -1;
    result.flip_second = -1;
    result.shadowed = 1'b0;
    result.unfixed = 1'b0;
    return result;
  endfunction

  task automatic write_lot(input int und, input btw_lot_entry_t entry);
    test_op_t write;
    write = make_op(OP_LOT_WRITE, und, 0, 0);
    write.lot = entry;
    send(write);
  endtask

  task automatic evaluate(input int und, input longint residual, input longint net);
    send(make_op(OP_EVAL, und, residual, net));
  endtask

  // lot array words, as the RAM wrapper tiles them
  function automatic logic [LotWordBits-1:0] read_word(input int und);
    logic [255:0] word;
    case (und / RowDepth)
      0: word = u_dut.u_table.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[und%RowDepth];
      1: word = u_dut.u_table.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[und%RowDepth];
      2: word = u_dut.u_table.u_ram.g_macro.g_row[2].g_col[0].u_macro.mem[und%RowDepth];
      default: word = u_dut.u_table.u_ram.g_macro.g_row[3].g_col[0].u_macro.mem[und%RowDepth];
    endcase
    return word[LotWordBits-1:0];
  endfunction

  function automatic void write_word(input int und, input logic [LotWordBits-1:0] value);
    logic [255:0] word;
    word = 256'(value);
    case (und / RowDepth)
      0: u_dut.u_table.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[und%RowDepth] = word;
      1: u_dut.u_table.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[und%RowDepth] = word;
      2: u_dut.u_table.u_ram.g_macro.g_row[2].g_col[0].u_macro.mem[und%RowDepth] = word;
      default: u_dut.u_table.u_ram.g_macro.g_row[3].g_col[0].u_macro.mem[und%RowDepth] = word;
    endcase
  endfunction

  function automatic void flip_word(input int und, input int first_bit, input int second_bit);
    logic [LotWordBits-1:0] word;
    word = read_word(und);
    word[first_bit] = ~word[first_bit];
    if (second_bit >= 0) word[second_bit] = ~word[second_bit];
    write_word(und, word);
  endfunction

  // a flip while nothing is in flight
  task automatic flip(input int und, input int first_bit, input int second_bit);
    flip_word(und, first_bit, second_bit);
    model_flip[und] = second_bit >= 0 ? 2 : 1;
  endtask

  // a flip in an idle slot between ops
  task automatic flip_between(input int und, input int first_bit, input int second_bit);
    test_op_t gap;
    gap = make_op(OP_NONE, und, 0, 0);
    gap.flip_first = first_bit;
    gap.flip_second = second_bit;
    send(gap);
  endtask

  // reset, then the clear of every underlying
  task automatic reset_and_clear(input int cycles);
    @(posedge clk);
    issue_q.delete();
    for (int und = 0; und < NumUnderlyings; und++) issue_q.push_back(make_op(OP_CLEAR, und, 0, 0));
    reset_cycles = cycles;
    while (reset_cycles != 0) @(posedge clk);
    drain();
  endtask

  // sweep of lot values with edge dividends
  function automatic longint random_bits(input int bits);
    longint value;
    value = {$urandom, $urandom};
    if (bits < 64) value = value & ((64'd1 << bits) - 1);
    return value;
  endfunction

  task automatic sweep_lot(input int lot);
    longint magnitudes[$];
    longint half;
    longint limit;
    btw_lot_entry_t entries[3];
    longint bands[3];
    int unds[3];
    longint max_residual;

    bands[0] = lot / 3;
    bands[1] = lot / 2 + 1;
    bands[2] = lot;
    for (int mode = 0; mode < 3; mode++) begin
      unds[mode] = mode + 3 * (lot % 300);
      entries[mode] =
          make_entry(lot, btw_round_e'(mode), bands[mode], 65535, 64'hffff_ffff, lot * 7 + mode);
      write_lot(unds[mode], entries[mode]);
    end

    half = longint'(lot) * 32768;
    limit = longint'(lot) << 32;
    max_residual = 64'h7fff_ffff_ffff_ffff;
    for (int mode = 0; mode < 3; mode++) begin
      longint band_scaled;
      band_scaled = bands[mode] * FracScale;
      magnitudes = '{
          0,
          band_scaled > 0 ? band_scaled - 1 : 0,
          band_scaled,
          (longint'(lot) - 1) * FracScale,
          longint'(lot) * FracScale - 1,
          longint'(lot) * FracScale,
          longint'(lot) * FracScale + 1,
          (longint'(lot) + 1) * FracScale,
          half - 1,
          half,
          half + 1,
          3 * half - 1,
          3 * half,
          3 * half + 1,
          limit - FracScale,
          limit - 1,
          limit,
          limit + FracScale,
          max_residual,
          longint'($urandom) % (limit + 1),
          random_bits(63)
      };
      foreach (magnitudes[i]) begin
        bit buy;
        buy = (i + mode) % 2 == 1;
        evaluate(unds[mode], buy ? -magnitudes[i] : magnitudes[i], 0);
      end
      evaluate(unds[mode], 64'sh8000_0000_0000_0000, 0);
    end

    // headroom edges on the cap quotient, for a sale and a buy
    begin
      longint rooms[$];
      longint cap;
      cap = 64'hffff_ffff;
      rooms = '{
          0,
          1,
          longint'(lot) - 1,
          longint'(lot),
          longint'(lot) + 1,
          longint'(lot) * 65535,
          longint'(lot) * 65536 - 1,
          longint'(lot) * 65536,
          longint'($urandom) % (longint'(lot) * 65536)
      };
      foreach (rooms[i]) begin
        if (i % 2 == 0) evaluate(unds[0], max_residual, cap - rooms[i]);
        else evaluate(unds[0], -max_residual, rooms[i] - cap);
      end
    end
  endtask

  // random traffic on a few underlyings
  function automatic btw_lot_entry_t random_entry();
    int lot;
    btw_round_e mode;
    longint band;
    int order_cap;
    longint pos_cap;

    case ($urandom_range(
        3
    ))
      0: lot = $urandom_range(1, 16);
      1: lot = $urandom_range(1, 1000);
      2: lot = 65535 - $urandom_range(100);
      default: lot = $urandom_range(1, 65535);
    endcase
    mode = btw_round_e'($urandom_range(2));
    case (mode)
      ROUND_ZERO: band = $urandom_range(3 * lot);
      ROUND_NEAREST: band = lot / 2 + 1 + $urandom_range(2 * lot);
      default: band = lot + $urandom_range(2 * lot);
    endcase
    if ($urandom_range(9) == 0) band = $urandom;
    order_cap = $urandom_range(9) == 0 ? 0 : $urandom_range(3) == 0 ? 65535 : $urandom_range(1, 50);
    case ($urandom_range(
        3
    ))
      0: pos_cap = 0;
      1: pos_cap = longint'(lot) * $urandom_range(200);
      2: pos_cap = $urandom;
      default: pos_cap = 64'hffff_ffff;
    endcase
    return make_entry(lot, mode, band, order_cap, pos_cap, $urandom);
  endfunction

  function automatic longint random_residual(input btw_lot_entry_t entry);
    longint lot;
    longint magnitude;
    lot = longint'(entry.lot);
    case ($urandom_range(
        7
    ))
      0: magnitude = random_bits(63);
      1: magnitude = longint'(entry.band) * FracScale - 1 + $urandom_range(2);
      2: magnitude = (lot << 32) - 1 + $urandom_range(2);
      3: magnitude = ($urandom_range(60) * lot * 2 + 1) * 32768 - 1 + $urandom_range(2);
      4: magnitude = random_bits(20);
      default: magnitude = ($urandom_range(80) * lot) * FracScale + random_bits(17) - 65536;
    endcase
    if (magnitude < 0) magnitude = 0;
    return $urandom_range(1) ? magnitude : -magnitude;
  endfunction

  int random_unds[$];
  btw_lot_entry_t last_written[NumUnderlyings];

  task automatic random_traffic(input int ops);
    for (int i = 0; i < ops; i++) begin
      test_op_t next;
      int und;
      int pick;
      btw_lot_entry_t entry;

      und = random_unds[$urandom_range(random_unds.size()-1)];
      entry = last_written[und];
      next = make_op(
          OP_EVAL,
          und,
          random_residual(
              entry
          ),
          longint'($signed(
              14'($urandom))) * longint'(entry.lot) / 4
      );
      if ($urandom_range(15) == 0) next.net = longint'($signed(NetHedgeWidth'(random_bits(48))));
      pick = $urandom_range(99);
      if (pick < 30) next.kind = OP_FILL;
      else if (pick < 38) next.kind = OP_UNDO;
      else if (pick < 42) next.kind = OP_START;
      else if (pick < 47) next.kind = OP_ADJUST;
      else if (pick < 50) next.kind = OP_IOC;
      else if (pick < 53) next.kind = OP_POS_WRITE;
      else if (pick < 56) next.kind = OP_POS_READ;
      else if (pick < 64) begin
        next.kind = OP_LOT_WRITE;
        next.lot  = random_entry();
        if ($urandom_range(4) == 0) begin
          next.reject = btw_lot_reject_e'($urandom_range(1, 4));
          if (next.reject == LOT_REJ_RECIP) next.lot.recip = next.lot.recip + 1;
        end else begin
          last_written[und] = next.lot;
        end
      end else if (pick < 68) next.kind = OP_LOT_READ;
      else if (pick < 71) next.kind = OP_UNFREEZE;
      else if (pick < 72) next.kind = OP_CLEAR;
      else next.kind = OP_EVAL;
      if (next.kind == OP_CLEAR) last_written[und] = '0;
      if ($urandom_range(40) == 0) next.freeze = btw_freeze_e'($urandom_range(1, 5));
      if (next.freeze == FRZ_LOT_ECC) next.freeze = FRZ_POS_ECC;
      send(next);
      if ($urandom_range(9) == 0) idle($urandom_range(1, 6));
    end
  endtask

  // directed bit-flip cases
  task automatic flip_cases();
    btw_lot_entry_t entry;
    btw_lot_entry_t other;
    logic [LotWordBits-1:0] clean;
    int und;

    und   = 700;
    entry = make_entry(1000, ROUND_NEAREST, 600, 40, 64'hffff_ffff, 32'h1234_5678);
    write_lot(und, entry);
    drain();

    // single flips at both ends of the data and in the check bits
    for (int i = 0; i < 5; i++) begin
      int bit_index;
      bit_index = i == 0 ? 0 : i == 1 ? LotEntryBits - 1 : i == 2 ? LotEntryBits
          : i == 3 ? LotWordBits - 1 : $urandom_range(LotWordBits - 1);
      clean = read_word(und);
      flip(und, bit_index, -1);
      // the next read of the entry follows 1 to 5 cycles after the detecting one
      evaluate(und, 5000 * FracScale, 0);
      for (int gap = 1; gap <= i; gap++) begin
        if (gap % 2 == 1) evaluate(und + 1, 2500 * FracScale, 0);
        else idle(1);
      end
      send(make_op(OP_LOT_READ, und, -3300 * FracScale, 0));
      evaluate(und, 2500 * FracScale, 0);
      evaluate(und + 1, 2500 * FracScale, 0);
      evaluate(und, 12345 * FracScale, 0);
      drain();
      if (!check(read_word(und) == clean)) report($sformatf("bit %0d not written back", bit_index));
      evaluate(und, 1500 * FracScale, 0);
      drain();
    end

    // double flips freeze the underlying and leave a zero entry
    for (int i = 0; i < 3; i++) begin
      int first;
      int second;
      first  = i == 0 ? 0 : i == 1 ? LotEntryBits - 1 : $urandom_range(LotWordBits - 1);
      second = i == 0 ? LotWordBits - 1 : i == 1 ? LotEntryBits : (first + 1) % LotWordBits;
      write_lot(und, entry);
      send(make_op(OP_UNFREEZE, und, 0, 0));
      drain();
      flip(und, first, second);
      send(make_op(OP_LOT_READ, und, 5000 * FracScale, 0));
      for (int gap = 1; gap <= i; gap++) evaluate(und + 1, 2500 * FracScale, 0);
      evaluate(und, 5000 * FracScale, 0);
      evaluate(und, 5000 * FracScale, 0);
      send(make_op(OP_UNFREEZE, und, 5000 * FracScale, 0));
      drain();
      if (!check(read_word(und) == '0))
        report($sformatf("bits %0d and %0d: entry not cleared", first, second));
    end

    // a write right after the detecting read wins over the write-back
    other = make_entry(300, ROUND_AWAY, 300, 9, 64'hffff_ffff, 32'h0bad_cafe);
    write_lot(und, entry);
    send(make_op(OP_UNFREEZE, und, 0, 0));
    drain();
    flip(und, 20, -1);
    evaluate(und, 5000 * FracScale, 0);
    write_lot(und, other);
    evaluate(und, 5000 * FracScale, 0);
    drain();
    if (!check(read_word(und) [LotEntryBits-1:0] == other))
      report("write-back overwrote a newer lot write");
    evaluate(und, 4000 * FracScale, 0);
    drain();

    // the same with the write two ops later, and a double flip
    flip(und, 3, 90);
    evaluate(und, 5000 * FracScale, 0);
    evaluate(und + 2, 5000 * FracScale, 0);
    write_lot(und, entry);
    send(make_op(OP_UNFREEZE, und, 0, 0));
    evaluate(und, 5000 * FracScale, 0);
    drain();
    if (!check(read_word(und) [LotEntryBits-1:0] == entry))
      report("zero write-back overwrote a lot write");

    // a flipped word is overwritten by a lot write before it is read
    flip(und, 100, -1);
    write_lot(und, other);
    evaluate(und, 5000 * FracScale, 0);
    drain();
    if (!check(read_word(und) [LotEntryBits-1:0] == other)) report("lot write lost after a flip");

    // a rejected lot write reads the entry and meets the flip
    flip(und, 40, -1);
    begin
      test_op_t rejected;
      rejected = make_op(OP_LOT_WRITE, und, 5000 * FracScale, 0);
      rejected.lot = make_entry(0, ROUND_ZERO, 0, 0, 0, 0);
      rejected.reject = LOT_REJ_LOT;
      send(rejected);
    end
    evaluate(und, 5000 * FracScale, 0);
    drain();

    // three events from one op, with more ops raising events behind it
    write_lot(und, entry);
    send(make_op(OP_UNFREEZE, und, 0, 0));
    drain();
    flip(und, 61, 62);
    for (int i = 0; i < 4; i++) begin
      test_op_t rejected;
      rejected = make_op(OP_LOT_WRITE, i == 0 ? und : und + 20 + i, 5000 * FracScale, 0);
      rejected.lot = entry;
      rejected.lot.band = 32'(i);
      rejected.reject = LOT_REJ_BAND;
      rejected.freeze = FRZ_POS_ECC;
      send(rejected);
    end
    write_lot(und, entry);
    send(make_op(OP_UNFREEZE, und, 0, 0));
    drain();

    // A flip lands between two reads two cycles apart. The second read
    // takes the entry of the first and does not meet it, the third does.
    write_lot(und, entry);
    send(make_op(OP_UNFREEZE, und, 0, 0));
    drain();
    for (int i = 0; i < 2; i++) begin
      test_op_t shadowed;
      evaluate(und, 5000 * FracScale, 0);
      flip_between(und, 9, i == 0 ? 10 : -1);
      shadowed = make_op(OP_LOT_READ, und, 5000 * FracScale, 0);
      shadowed.shadowed = 1'b1;
      send(shadowed);
      shadowed.kind = OP_EVAL;
      send(shadowed);
      evaluate(und + 1, 5000 * FracScale, 0);
      evaluate(und + 1, 5000 * FracScale, 0);
      evaluate(und, 5000 * FracScale, 0);
      drain();
      write_lot(und, entry);
      send(make_op(OP_UNFREEZE, und, 0, 0));
      drain();
    end

    // Five corrections meet four write-back slots while ops fill every port
    // cycle. The fifth is met again on every read until idle cycles free a
    // slot.
    for (int i = 0; i < 5; i++) write_lot(und + 10 + i, entry);
    drain();
    clean = read_word(und + 14);
    for (int i = 0; i < 5; i++) flip(und + 10 + i, 5 + i * 30, i == 3 ? 150 : -1);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 5; i++) begin
        test_op_t read;
        read = make_op(round == 1 ? OP_LOT_READ : OP_EVAL, und + 10 + i, 4100 * FracScale, 0);
        // the last read is followed by idle cycles, which free a slot in time
        read.unfixed = i == 4 && round < 2;
        send(read);
      end
    end
    drain();
    for (int i = 0; i < 5; i++) evaluate(und + 10 + i, 4100 * FracScale, 0);
    drain();
    if (!check(read_word(und + 14) == clean)) report("fifth correction never written back");
    evaluate(und + 14, 4100 * FracScale, 0);
    drain();
  endtask

  // back-to-back writes and reads of one entry
  task automatic forwarding_cases();
    btw_lot_entry_t entries[4];
    for (int i = 0; i < 4; i++) entries[i] = random_entry();
    for (int gap = 0; gap < 6; gap++) begin
      write_lot(40, entries[0]);
      write_lot(40, entries[1]);
      idle(gap);
      evaluate(40, 3 * longint'(entries[1].band) * FracScale, 0);
      send(make_op(OP_LOT_READ, 40, 0, 0));
      write_lot(40, entries[2]);
      evaluate(40, 3 * longint'(entries[2].band) * FracScale, 0);
      begin
        test_op_t rejected;
        rejected = make_op(OP_LOT_WRITE, 40, 0, 0);
        rejected.lot = entries[3];
        rejected.lot.recip = rejected.lot.recip - 1;
        rejected.reject = LOT_REJ_RECIP;
        send(rejected);
      end
      idle(gap);
      send(make_op(OP_LOT_READ, 40, 0, 0));
      send(make_op(OP_CLEAR, 40, 0, 0));
      evaluate(40, 3 * longint'(entries[2].band) * FracScale, 0);
    end
    drain();
  endtask

  // frozen flags
  task automatic frozen_cases();
    btw_lot_entry_t entry;
    test_op_t frozen_op;
    entry = make_entry(100, ROUND_NEAREST, 51, 100, 64'hffff_ffff, 32'h55);
    write_lot(9, entry);
    evaluate(9, 150 * FracScale, 0);
    frozen_op = make_op(OP_FILL, 9, 250 * FracScale, 0);
    frozen_op.freeze = FRZ_RESIDUAL_OVF;
    send(frozen_op);
    evaluate(9, 250 * FracScale, 0);
    send(make_op(OP_POS_READ, 9, 250 * FracScale, 0));
    send(make_op(OP_UNFREEZE, 9, 250 * FracScale, 0));
    evaluate(9, 250 * FracScale, 0);
    frozen_op.freeze = FRZ_NET_OVF;
    frozen_op.kind   = OP_UNFREEZE;
    send(frozen_op);
    evaluate(9, 250 * FracScale, 0);
    send(make_op(OP_CLEAR, 9, 250 * FracScale, 0));
    write_lot(9, entry);
    evaluate(9, 250 * FracScale, 0);
    drain();
  endtask

  // in-flight units and the position cap
  task automatic inflight_cases();
    btw_lot_entry_t entry;
    random_unds = '{3, 4};
    order_unds = '{3, 4};
    entry = make_entry(10, ROUND_ZERO, 10, 1000, 95, 32'h77);
    write_lot(3, entry);
    write_lot(4, entry);
    last_written[3] = entry;
    last_written[4] = entry;
    start_percent   = 30;
    for (int i = 0; i < 400; i++) begin
      evaluate($urandom_range(3, 4), longint'($signed(12'($urandom))) * FracScale, longint'($signed(
               9'($urandom))));
    end
    start_percent = 0;
    drain();
  endtask

  int lot_stride;
  int random_ops;

  initial begin
    if (!$value$plusargs("lot_stride=%d", lot_stride)) lot_stride = 1;
    if (!$value$plusargs("random_ops=%d", random_ops)) random_ops = 40000;
    passed = 0;
    failed = 0;
    decisions_checked = 0;
    orders_seen = 0;
    model_corr = 0;
    model_uncorr = 0;
    seen_corr = 0;
    seen_uncorr = 0;
    cycle = 0;
    start_percent = 0;
    rst_n = 1'b0;
    reset_cycles = 0;
    drive_idle();
    for (int i = 0; i < NumUnderlyings; i++) begin
      model_flip[i]   = 0;
      last_written[i] = '0;
    end

    reset_and_clear(5);
    frozen_cases();
    forwarding_cases();
    inflight_cases();
    flip_cases();

    for (int lot = 1; lot <= 65535; lot += lot_stride) sweep_lot(lot);
    if (lot_stride > 1) sweep_lot(65535);
    drain();
    $display("sweep done in cycle %0d, %0d decisions checked", cycle, decisions_checked);

    random_unds = '{100, 101, 102, 103, 356, 612, 1023};
    order_unds  = random_unds;
    foreach (random_unds[i]) begin
      last_written[random_unds[i]] = random_entry();
      write_lot(random_unds[i], last_written[random_unds[i]]);
    end
    start_percent = 5;
    random_traffic(random_ops);

    // reset in mid-traffic, then an op in the first cycle after it
    repeat ($urandom_range(3, 12)) @(negedge clk);
    reset_and_clear(3);
    foreach (random_unds[i]) begin
      last_written[random_unds[i]] = random_entry();
      write_lot(random_unds[i], last_written[random_unds[i]]);
    end
    random_traffic(random_ops / 8);
    start_percent = 0;
    drain();

    $display("%0d decisions checked, %0d with an order", decisions_checked, orders_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || decisions_checked == 0) $fatal(1, "lot_round unit test failed");
    $finish;
  end

endmodule
