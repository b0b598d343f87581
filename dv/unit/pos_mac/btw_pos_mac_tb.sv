module btw_pos_mac_tb;
  import btw_pkg::*;
  import btw_pos_mac_tb_pkg::*;

  localparam int HotUnds = 8;
  localparam int TestOptions = 256;
  localparam int PosTileDepth = 128;
  localparam int PosTileWidth = 64;
  localparam int PosRows = NumUnderlyings / PosTileDepth;
  localparam int PosCols = (PosWordBits + PosTileWidth - 1) / PosTileWidth;
  localparam int OptTileDepth = 2048;
  localparam int OptTileWidth = 39;
  localparam int OptRows = NumOptions / OptTileDepth;
  localparam int OptCols = (OptWordBits + OptTileWidth - 1) / OptTileWidth;
  localparam int ReleaseDelay = PosLatency + LotLatency + 1;
  localparam int MaxFailures = 20;
  localparam int EventBufferDepth = 16;
  localparam int FrameRecords = 8;

  // clock, reset, cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // units under test
  btw_win_if fill ();
  btw_lkp_if lkp ();
  btw_host_if host ();
  btw_hop_if hop_start ();
  btw_hop_if hop_done ();
  btw_op_if op ();
  btw_dep_if dep ();
  btw_evt_if evt ();
  btw_opt_host_if opt ();

  logic [15:0] scrub_interval;
  logic opt_init_busy;
  logic opt_corr_inc;
  logic opt_uncorr_inc;
  logic pos_init_busy;
  logic pos_corr_inc;
  logic pos_uncorr_inc;
  logic rejected_inc;
  logic undone_inc;

  btw_opt_tbl u_opt_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .lkp           (lkp),
      .host          (opt),
      .scrub_interval(scrub_interval),
      .init_busy     (opt_init_busy),
      .corr_inc      (opt_corr_inc),
      .uncorr_inc    (opt_uncorr_inc)
  );

  btw_pos_mac u_pos_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill        (fill),
      .lkp         (lkp),
      .host        (host),
      .hop_start   (hop_start),
      .hop_done    (hop_done),
      .op          (op),
      .dep         (dep),
      .evt         (evt),
      .init_busy   (pos_init_busy),
      .corr_inc    (pos_corr_inc),
      .uncorr_inc  (pos_uncorr_inc),
      .rejected_inc(rejected_inc),
      .undone_inc  (undone_inc)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("cycle %0d: FAIL %s", cycle, what);
      if (failed >= MaxFailures) $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
  endfunction

  // position model
  btw_pos_model model;

  // option table as written, and the damage done to each code word
  bit opt_valid_m[int];
  int opt_und_m[int];
  logic [UnitsWidth-1:0] opt_units_m[int];
  int opt_index_flips[int];
  int opt_index_bit[int];
  int opt_units_flips[int];
  int opt_units_bit[int];
  int opt_corr_expected = 0;
  int opt_uncorr_expected = 0;

  // damage to position words, and the last cycle each underlying was issued
  int pos_flips[int];
  int pos_flip_bit[int];
  longint last_issue[int];

  // fills planned per cycle, with the lookup result expected at request time
  typedef struct {
    btw_win_item_t item;
    bit looked_up;
    bit valid;
    int und;
    logic [UnitsWidth-1:0] hedge_units;
    bit index_err;
    bit units_err;
  } plan_t;

  plan_t plans[longint];
  btw_win_item_t verdict_q[$];

  // ops issued and waiting for their late result
  typedef struct {
    longint issue;
    model_op_t op;
    logic signed [OrderUnitsWidth-1:0] amount;
  } late_t;

  late_t late_q[$];

  // undo pools: 0 pending, 1 failed (undo due from when), 2 undone (released at when)
  typedef struct {
    int line;
    int und;
    wide_t contribution;
    int state;
    longint when;
  } entry_t;

  typedef struct {
    int und;
    wide_t contribution;
  } undo_t;

  entry_t pool[$];
  undo_t undo_open[$];

  // requests for the drivers, each from a given cycle on
  typedef struct {
    longint at;
    btw_host_op_t op;
  } host_req_t;

  typedef struct {
    longint at;
    btw_hedge_op_t op;
  } hop_req_t;

  typedef struct {
    longint at;
    bit write;
    int id;
    btw_opt_entry_t entry;
  } opt_req_t;

  typedef struct {
    btw_hedge_op_t op;
    longint avail;
  } hop_offer_t;

  typedef struct {
    longint due;
    btw_opt_entry_t entry;
    bit index_err;
    bit units_err;
  } opt_rsp_t;

  host_req_t host_q[$];
  hop_req_t start_q[$];
  hop_req_t done_q[$];
  opt_req_t opt_q[$];
  hop_offer_t start_offer[$];
  hop_offer_t done_offer[$];
  opt_rsp_t opt_rsp_q[$];
  btw_event_t event_q[$];
  bit overflow_due[longint];
  int overflow_seen = 0;

  // expected and seen counts
  int rejected_expected = 0;
  int undone_expected = 0;
  int rejected_seen = 0;
  int undone_seen = 0;
  int pos_corr_seen = 0;
  int pos_uncorr_seen = 0;
  int opt_corr_seen = 0;
  int opt_uncorr_seen = 0;
  int clear_next = 0;

  // coverage of the interesting cases
  int forwarded_ops[5];
  int freeze_seen[16];
  int undo_ops = 0;
  int kinds_seen[16];

  // traffic knobs
  bit traffic = 1'b0;
  int fill_percent = 40;
  int verdict_percent = 6;
  int host_percent = 30;
  int hop_percent = 8;
  int flip_percent = 2;
  int reject_percent = 4;
  int opt_flip_percent = 0;
  int big_percent = 3;
  longint seq_next = 1;

  // helpers
  function automatic int pick_und();
    return $urandom_range(0, 99) < 85 ? $urandom_range(0, HotUnds - 1) :
        $urandom_range(0, NumUnderlyings - 1);
  endfunction

  function automatic btw_opt_entry_t opt_model_entry(int id);
    btw_opt_entry_t entry;
    entry.index.valid = opt_valid_m.exists(id) ? opt_valid_m[id] : 1'b0;
    entry.index.und   = opt_und_m.exists(id) ? UndWidth'(opt_und_m[id]) : '0;
    entry.hedge_units = opt_units_m.exists(id) ? opt_units_m[id] : '0;
    return entry;
  endfunction

  function automatic int flips_of(ref int flips[int], input int key);
    return flips.exists(key) ? flips[key] : 0;
  endfunction

  function automatic wide_t contribution_of(btw_win_item_t item,
                                            logic [UnitsWidth-1:0] hedge_units);
    wide_t quantity;
    quantity = wide_t'(item.qty);
    if (item.sell) quantity = -quantity;
    return quantity * wide_t'($signed(hedge_units));
  endfunction

  function automatic btw_reject_e reject_of(plan_t plan);
    if (plan.item.reject != REJ_NONE) return plan.item.reject;
    if (plan.index_err) return REJ_OPT_UND_ECC;
    if (!plan.valid) return REJ_OPT_INVALID;
    if (plan.units_err) return REJ_OPT_DATA_ECC;
    return REJ_NONE;
  endfunction

  // Undo order is free, so a failed entry may still hold a slot in either
  // line, and it is counted against both.
  function automatic int pool_count(int line);
    int count = 0;
    foreach (pool[i]) if (pool[i].line == line || pool[i].state != 0) count++;
    return count;
  endfunction

  function automatic int planned_pending(int line);
    int count = 0;
    foreach (plans[c]) begin
      if (plans[c].item.pending && plans[c].item.line == line) count++;
    end
    return count;
  endfunction

  function automatic btw_win_item_t fill_item(int line, bit pending, int opt_id, bit sell, int qty,
                                              btw_reject_e reject);
    btw_win_item_t item;
    item = '0;
    item.kind = WIN_FILL;
    item.line = line[0];
    item.pending = pending;
    item.replay = $urandom_range(0, 3) == 0;
    item.slot = SlotWidth'($urandom_range(0, NumSessions - 1));
    item.seq = {32'($urandom), 32'(seq_next)};
    seq_next++;
    item.opt_id = OptIdWidth'(opt_id);
    item.sell = sell;
    item.qty = QtyMagWidth'(qty);
    item.reject = reject;
    item.opt_id_low = reject == REJ_OPT_ID ? 16'($urandom) : 16'(opt_id);
    item.side_raw = reject == REJ_SIDE ? 8'($urandom_range(2, 255)) : 8'(sell);
    item.qty_low = 24'(qty);
    return item;
  endfunction

  function automatic btw_win_item_t verdict_item(int line, bit good);
    btw_win_item_t item;
    item = '0;
    item.kind = good ? WIN_COMMIT : WIN_ROLLBACK;
    item.line = line[0];
    return item;
  endfunction

  function automatic int random_qty();
    int pick = $urandom_range(0, 9);
    if (pick == 0) return QtyMax;
    if (pick == 1) return 1;
    if (pick < 5) return $urandom_range(1, 100);
    return $urandom_range(1, QtyMax);
  endfunction

  function automatic logic [UnitsWidth-1:0] random_units();
    int pick = $urandom_range(0, 9);
    if (pick == 0) return 32'h8000_0000;
    if (pick == 1) return 32'h7fff_ffff;
    if (pick < 6) return 32'($signed($urandom_range(0, 1 << 20)) - (1 << 19));
    return 32'($urandom);
  endfunction

  function automatic logic signed [ResidualWidth-1:0] random_residual();
    int pick = $urandom_range(0, 99);
    if (pick < big_percent)
      return $urandom_range(
          0, 1
      ) ? 64'sh7fff_ffff_ffff_0000 + 64'($urandom_range(
          0, 65535
      )) : 64'sh8000_0000_0000_0000 + 64'($urandom_range(
          0, 65535
      ));
    if (pick < 50) return 64'($signed($urandom_range(0, 1 << 24)) - (1 << 23)) <<< 16;
    return {32'($urandom), 32'($urandom)};
  endfunction

  function automatic logic signed [NetHedgeWidth-1:0] random_net();
    int pick = $urandom_range(0, 99);
    if (pick < big_percent)
      return $urandom_range(
          0, 1
      ) ? 48'sh7fff_ffff_0000 + 48'($urandom_range(
          0, 65535
      )) : 48'sh8000_0000_0000 + 48'($urandom_range(
          0, 65535
      ));
    return 48'($signed($urandom_range(0, 1 << 24)) - (1 << 23));
  endfunction

  function automatic btw_host_op_t random_host_op();
    btw_host_op_t host_op;
    int pick = $urandom_range(0, 99);
    host_op = '0;
    host_op.und = UndWidth'(pick_und());
    host_op.lot.lot = 16'($urandom);
    host_op.lot.recip = {1'b0, 32'($urandom)};
    host_op.lot.band = 32'($urandom);
    host_op.lot.instrument = 32'($urandom);
    if (pick < 25) begin
      host_op.kind  = OP_ADJUST;
      host_op.value = random_residual();
    end else if (pick < 40) begin
      host_op.kind  = OP_IOC;
      host_op.value = ResidualWidth'($signed(32'($urandom)));
    end else if (pick < 55) begin
      host_op.kind = OP_POS_WRITE;
      host_op.value = random_residual();
      host_op.net_hedge = random_net();
    end else if (pick < 70) begin
      host_op.kind = OP_POS_READ;
    end else if (pick < 78) begin
      host_op.kind = OP_LOT_WRITE;
      host_op.lot_reject = btw_lot_reject_e'($urandom_range(0, 4));
    end else if (pick < 85) begin
      host_op.kind = OP_LOT_READ;
    end else if (pick < 92) begin
      host_op.kind = OP_UNFREEZE;
    end else begin
      host_op.kind = OP_EVAL;
    end
    return host_op;
  endfunction

  function automatic btw_hedge_op_t random_hedge_op(bit done);
    btw_hedge_op_t hedge_op;
    hedge_op.und = UndWidth'(pick_und());
    if (done) hedge_op.kind = $urandom_range(0, 3) == 0 ? OP_ABORT : OP_COMMIT;
    else hedge_op.kind = $urandom_range(0, 3) == 0 ? OP_EVAL : OP_START;
    if ($urandom_range(0, 99) < big_percent) begin
      hedge_op.amount = $urandom_range(0, 1) ? 33'sh0_ffff_ffff : 33'sh1_0000_0000;
    end else begin
      hedge_op.amount = OrderUnitsWidth'($signed($urandom_range(0, 200000)) - 100000);
    end
    return hedge_op;
  endfunction

  // bit flips
  // Each tile takes the flips queued for it, so that several flips in one
  // time step all land.
  event pos_flip_event;
  event opt_flip_event;
  int pos_flip_q[PosRows][PosCols][$];
  int opt_flip_q[OptRows][OptCols][$];

  for (genvar r = 0; r < PosRows; r++) begin : g_pos_row
    for (genvar c = 0; c < PosCols; c++) begin : g_pos_col
      always @(pos_flip_event) begin
        while (pos_flip_q[r][c].size() > 0) begin
          automatic int flip = pos_flip_q[r][c].pop_front();
          u_pos_mac.u_pipe.u_ram.g_macro.g_row[r].g_col[c].u_macro.mem[flip / PosTileWidth][flip % PosTileWidth] ^= 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < OptRows; r++) begin : g_opt_row
    for (genvar c = 0; c < OptCols; c++) begin : g_opt_col
      always @(opt_flip_event) begin
        while (opt_flip_q[r][c].size() > 0) begin
          automatic int flip = opt_flip_q[r][c].pop_front();
          u_opt_tbl.u_ram.g_macro.g_row[r].g_col[c].u_macro.mem[flip / OptTileWidth][flip % OptTileWidth] ^= 1'b1;
        end
      end
    end
  end

  // flip one more bit of a position word, never the same bit twice
  task automatic flip_pos(int und);
    int bit_at = $urandom_range(0, PosWordBits - 1);
    while (flips_of(
        pos_flips, und
    ) > 0 && pos_flip_bit[und] == bit_at) begin
      bit_at = $urandom_range(0, PosWordBits - 1);
    end
    pos_flip_q[und/PosTileDepth][bit_at/PosTileWidth].push_back(
        (und % PosTileDepth) * PosTileWidth + bit_at % PosTileWidth);
    ->pos_flip_event;
    pos_flips[und] = flips_of(pos_flips, und) + 1;
    pos_flip_bit[und] = bit_at;
  endtask

  // flip one more bit of an option's index or units code word
  task automatic flip_opt(int id, bit index_word);
    int low = index_word ? OptUnitsCode : 0;
    int high = index_word ? OptWordBits - 1 : OptUnitsCode - 1;
    int bit_at = $urandom_range(low, high);
    if (index_word) begin
      while (flips_of(
          opt_index_flips, id
      ) > 0 && opt_index_bit[id] == bit_at) begin
        bit_at = $urandom_range(low, high);
      end
      opt_index_flips[id] = flips_of(opt_index_flips, id) + 1;
      opt_index_bit[id]   = bit_at;
    end else begin
      while (flips_of(
          opt_units_flips, id
      ) > 0 && opt_units_bit[id] == bit_at) begin
        bit_at = $urandom_range(low, high);
      end
      opt_units_flips[id] = flips_of(opt_units_flips, id) + 1;
      opt_units_bit[id]   = bit_at;
    end
    opt_flip_q[id/OptTileDepth][bit_at/OptTileWidth].push_back(
        (id % OptTileDepth) * OptTileWidth + bit_at % OptTileWidth);
    ->opt_flip_event;
  endtask

  // A read meets every flip of the word. Single flips are corrected and
  // written back before the next read in these tests, double flips stay.
  function automatic void opt_read_seen(int id, output bit index_err, output bit units_err);
    int index_flips = flips_of(opt_index_flips, id);
    int units_flips = flips_of(opt_units_flips, id);
    index_err = index_flips >= 2;
    units_err = units_flips >= 2;
    if (index_flips == 1 || units_flips == 1) opt_corr_expected++;
    if (index_err || units_err) opt_uncorr_expected++;
    if (index_flips == 1) opt_index_flips[id] = 0;
    if (units_flips == 1) opt_units_flips[id] = 0;
  endfunction

  // driver
  // Every input changes at the falling edge, so the units and the monitor
  // both see one stable value per cycle.
  function automatic plan_t new_plan(btw_win_item_t item);
    plan_t plan;
    plan.item = item;
    plan.looked_up = item.reject == REJ_NONE;
    plan.valid = 1'b0;
    plan.und = 0;
    plan.hedge_units = '0;
    plan.index_err = 1'b0;
    plan.units_err = 1'b0;
    return plan;
  endfunction

  function automatic void plan_fill(longint at, btw_win_item_t item);
    plans[at] = new_plan(item);
  endfunction

  function automatic void plan_random_fill(longint at);
    int line = $urandom_range(0, 1);
    bit pending = $urandom_range(0, 3) != 0;
    btw_reject_e reject = REJ_NONE;
    int pick = $urandom_range(0, 99);
    if (pick < reject_percent) reject = btw_reject_e'($urandom_range(1, 3));
    if (pool_count(line) + planned_pending(line) >= UndoPerLine) pending = 1'b0;
    plan_fill(at, fill_item(
              line,
              pending,
              $urandom_range(
                  0, TestOptions - 1
              ),
              $urandom_range(
                  0, 1
              ),
              random_qty(),
              reject
              ));
  endfunction

  task automatic drive_cycle();
    longint now = cycle;
    bit quiet;

    // bit flips first, so that reads in this cycle meet them
    if (traffic && $urandom_range(0, 99) < flip_percent) begin
      int und = pick_und();
      if ((!last_issue.exists(
              und
          ) || last_issue[und] <= now - 6) && flips_of(
              pos_flips, und
          ) < 2) begin
        flip_pos(und);
      end
    end
    if (traffic && $urandom_range(0, 999) < opt_flip_percent) begin
      int id = $urandom_range(TestOptions / 2, TestOptions - 1);
      bit index_word = $urandom_range(0, 1);
      if (index_word && flips_of(opt_index_flips, id) < 2) flip_opt(id, 1'b1);
      if (!index_word && flips_of(opt_units_flips, id) < 2) flip_opt(id, 1'b0);
      // a single flip is made double at once, since its write-back time is not modelled
      if (index_word && flips_of(opt_index_flips, id) == 1) flip_opt(id, 1'b1);
      if (!index_word && flips_of(opt_units_flips, id) == 1) flip_opt(id, 1'b0);
    end

    // fill interface: a planned fill, else a verdict
    quiet = pos_init_busy || !rst_n;
    fill.valid = 1'b0;
    fill.item = '0;
    if (plans.exists(now)) begin
      fill.valid = 1'b1;
      fill.item  = plans[now].item;
    end else if (verdict_q.size() > 0) begin
      fill.valid = 1'b1;
      fill.item  = verdict_q.pop_front();
    end else if (traffic && !quiet && $urandom_range(0, 99) < verdict_percent) begin
      fill.valid = 1'b1;
      fill.item  = verdict_item($urandom_range(0, 1), $urandom_range(0, 99) < 60);
    end

    // lookups for the fills two cycles ahead
    if (traffic && !quiet && !plans.exists(
            now + OptLookupLatency
        ) && $urandom_range(
            0, 99
        ) < fill_percent) begin
      plan_random_fill(now + OptLookupLatency);
    end
    lkp.req_valid  = 1'b0;
    lkp.req_opt_id = '0;
    if (plans.exists(now + OptLookupLatency) && plans[now+OptLookupLatency].looked_up) begin
      plan_t plan = plans[now+OptLookupLatency];
      btw_opt_entry_t entry = opt_model_entry(int'(plan.item.opt_id));
      lkp.req_valid = 1'b1;
      lkp.req_opt_id = plan.item.opt_id;
      plan.valid = entry.index.valid;
      plan.und = int'(entry.index.und);
      plan.hedge_units = entry.hedge_units;
      opt_read_seen(int'(plan.item.opt_id), plan.index_err, plan.units_err);
      plans[now+OptLookupLatency] = plan;
    end

    // option table host port
    opt.valid  = 1'b0;
    opt.write  = 1'b0;
    opt.opt_id = '0;
    opt.entry  = '0;
    if (opt_q.size() > 0 && opt_q[0].at <= now) begin
      opt.valid  = 1'b1;
      opt.write  = opt_q[0].write;
      opt.opt_id = OptIdWidth'(opt_q[0].id);
      opt.entry  = opt_q[0].entry;
    end

    // host ops
    if (traffic && !quiet && host_q.size() == 0 && $urandom_range(0, 99) < host_percent) begin
      host_q.push_back('{now, random_host_op()});
    end
    host.op_valid = 1'b0;
    host.op = '0;
    if (host_q.size() > 0 && host_q[0].at <= now) begin
      host.op_valid = 1'b1;
      host.op = host_q[0].op;
    end

    // start and done messages, each pulsed for one cycle
    if (traffic && !quiet && $urandom_range(0, 99) < hop_percent) begin
      if ($urandom_range(0, 1)) done_q.push_back('{now, random_hedge_op(1'b1)});
      else start_q.push_back('{now, random_hedge_op(1'b0)});
    end
    hop_done.valid = 1'b0;
    hop_done.op = '0;
    if (done_q.size() > 0 && done_q[0].at <= now && done_offer.size() < 2 && !quiet) begin
      hop_done.valid = 1'b1;
      hop_done.op = done_q.pop_front().op;
    end
    hop_start.valid = 1'b0;
    hop_start.op = '0;
    if (start_q.size() > 0 && start_q[0].at <= now && start_offer.size() < 2 && !quiet) begin
      hop_start.valid = 1'b1;
      hop_start.op = start_q.pop_front().op;
    end
  endtask

  function automatic int seed_from_args();
    int seed;
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  initial begin
    process::self().srandom(seed_from_args() + 1);
    fill.valid = 1'b0;
    fill.item = '0;
    lkp.req_valid = 1'b0;
    lkp.req_opt_id = '0;
    host.op_valid = 1'b0;
    host.op = '0;
    hop_start.valid = 1'b0;
    hop_start.op = '0;
    hop_done.valid = 1'b0;
    hop_done.op = '0;
    opt.valid = 1'b0;
    opt.write = 1'b0;
    opt.opt_id = '0;
    opt.entry = '0;
    scrub_interval = '0;
    forever begin
      @(negedge clk);
      drive_cycle();
    end
  end

  // monitor
  function automatic void forget_all();
    plans.delete();
    verdict_q.delete();
    late_q.delete();
    pool.delete();
    undo_open.delete();
    start_offer.delete();
    done_offer.delete();
    opt_rsp_q.delete();
    event_q.delete();
    overflow_due.delete();
    model.reset();
    opt_valid_m.delete();
    opt_und_m.delete();
    opt_units_m.delete();
    opt_index_flips.delete();
    opt_units_flips.delete();
    pos_flips.delete();
    last_issue.delete();
    clear_next = 0;
    rejected_expected = rejected_seen;
    undone_expected = undone_seen;
    opt_corr_expected = opt_corr_seen;
    opt_uncorr_expected = opt_uncorr_seen;
    model.corr_count = pos_corr_seen;
    model.uncorr_count = pos_uncorr_seen;
  endfunction

  function automatic btw_event_t rejected_event(btw_win_item_t item, btw_reject_e reason);
    btw_event_t event_data;
    event_data.w0 = {EVT_RECORD_REJECTED, reason, item.line, item.slot, item.opt_id_low};
    event_data.w1 = item.seq[31:0];
    event_data.w2 = item.seq[63:32];
    event_data.w3 = {item.side_raw, item.qty_low};
    return event_data;
  endfunction

  function automatic btw_event_t index_lost_event(btw_win_item_t item);
    btw_event_t event_data;
    event_data = '0;
    event_data.w0 = {EVT_OPT_INDEX_LOST, 10'b0, item.opt_id};
    return event_data;
  endfunction

  function automatic string sorted_unds(int unds[$]);
    string text = "";
    unds.sort();
    foreach (unds[i]) text = {text, $sformatf(" %0d", unds[i])};
    return text;
  endfunction

  // the pools as the units show them, against the model
  function automatic void check_pools();
    int seen_failed [$];
    int model_failed[$];
    for (int line = 0; line < NumLines; line++) begin
      int seen_pending [$];
      int model_pending[$];
      for (int i = line * UndoPerLine; i < (line + 1) * UndoPerLine; i++) begin
        if (dep.pending[i]) seen_pending.push_back(int'(dep.und[i]));
      end
      foreach (pool[i]) begin
        if (pool[i].line == line && pool[i].state == 0) model_pending.push_back(pool[i].und);
      end
      if (seen_pending.size() + model_pending.size() > 0) begin
        check(sorted_unds(seen_pending) == sorted_unds(model_pending), $sformatf(
              "line %0d pending {%s } expected {%s }",
              line,
              sorted_unds(
                  seen_pending
              ),
              sorted_unds(
                  model_pending
              )
              ));
      end
    end

    // the order of undo ops is free, so failed entries are compared over both lines
    for (int i = 0; i < UndoEntries; i++) begin
      if (dep.failed[i]) seen_failed.push_back(int'(dep.und[i]));
    end
    foreach (pool[i]) if (pool[i].state != 0) model_failed.push_back(pool[i].und);
    if (seen_failed.size() + model_failed.size() > 0) begin
      check(sorted_unds(seen_failed) == sorted_unds(model_failed), $sformatf(
            "failed {%s } expected {%s }", sorted_unds(seen_failed), sorted_unds(model_failed)));
    end
  endfunction

  // the op that the arbiter must choose this cycle, from what was offered
  function automatic void check_issue(longint now);
    late_t entry;
    bit expect_op = 1'b0;
    btw_op_kind_e kind = OP_NONE;
    int und = 0;
    btw_reject_e reject = REJ_NONE;
    plan_t plan;
    bit is_fill;

    entry.issue = now;
    entry.amount = '0;
    entry.op.delta_residual = 0;
    entry.op.delta_net = 0;
    entry.op.set = 1'b0;
    entry.op.set_residual = 0;
    entry.op.set_net = 0;
    entry.op.opt_ecc = 1'b0;
    entry.op.flips = 0;

    is_fill = fill.valid && fill.item.kind == WIN_FILL;
    if (is_fill) begin
      check(plans.exists(now), "fill without a plan");
      plan   = plans[now];
      reject = reject_of(plan);
    end

    if (pos_init_busy) begin
      check(!is_fill, "fill offered during init");
      if (op.early_valid) begin
        check(op.early.kind == OP_CLEAR && int'(op.early.und) == clear_next, $sformatf(
              "init op %s und %0d, expected clear of %0d",
              op.early.kind.name(),
              op.early.und,
              clear_next
              ));
        expect_op = 1'b1;
        kind = OP_CLEAR;
        und = clear_next;
        entry.op.set = 1'b1;
        clear_next++;
      end
      check(!host.op_ready, "host op taken during init");
    end else if (is_fill && reject inside {REJ_NONE, REJ_OPT_DATA_ECC}) begin
      expect_op = 1'b1;
      kind = OP_FILL;
      und = plan.und;
      entry.op.opt_ecc = reject == REJ_OPT_DATA_ECC;
      if (reject == REJ_NONE)
        entry.op.delta_residual = contribution_of(plan.item, plan.hedge_units);
    end else if (done_offer.size() > 0 && done_offer[0].avail <= now) begin
      hop_offer_t offer = done_offer.pop_front();
      expect_op = 1'b1;
      kind = offer.op.kind;
      und = int'(offer.op.und);
      entry.amount = offer.op.amount;
      if (kind == OP_COMMIT) begin
        entry.op.delta_residual = -(wide_t'(offer.op.amount) <<< FracBits);
        entry.op.delta_net = wide_t'(offer.op.amount);
      end
    end else if (start_offer.size() > 0 && start_offer[0].avail <= now) begin
      hop_offer_t offer = start_offer.pop_front();
      expect_op = 1'b1;
      kind = offer.op.kind;
      und = int'(offer.op.und);
      entry.amount = offer.op.amount;
    end else begin
      int eligible = -1;
      foreach (pool[i]) begin
        if (pool[i].state == 1 && pool[i].when <= now && eligible < 0) eligible = i;
      end
      if (eligible >= 0) begin
        int chosen = -1;
        expect_op = 1'b1;
        kind = OP_UNDO;
        und = int'(op.early.und);
        foreach (pool[i]) begin
          if (pool[i].state == 1 && pool[i].when <= now && pool[i].und == und && chosen < 0)
            chosen = i;
        end
        check(chosen >= 0, $sformatf("undo of und %0d, which has no failed entry", und));
        if (chosen >= 0) begin
          pool[chosen].state = 2;
          pool[chosen].when  = now + ReleaseDelay;
        end
        undone_expected++;
        undo_ops++;
      end else if (host.op_valid) begin
        expect_op = 1'b1;
        kind = host.op.kind;
        und = int'(host.op.und);
        check(host.op_ready, "host op not taken in a free cycle");
        if (kind == OP_ADJUST) begin
          entry.op.delta_residual = wide_t'(host.op.value);
        end else if (kind == OP_IOC) begin
          entry.op.delta_residual = wide_t'(sext48(host.op.value[47:0])) <<< FracBits;
          entry.op.delta_net = -wide_t'(sext48(host.op.value[47:0]));
        end else if (kind == OP_POS_WRITE) begin
          entry.op.set = 1'b1;
          entry.op.set_residual = host.op.value;
          entry.op.set_net = sext48(host.op.net_hedge);
        end
        check(op.early.lot == host.op.lot && op.early.lot_reject == host.op.lot_reject,
              "lot data of a host op not passed in early");
      end
    end

    if (!pos_init_busy && host.op_ready)
      check(kind == host.op.kind && host.op_valid, "host op taken out of turn");

    check(op.early_valid == expect_op, $sformatf(
          "early_valid %0b, expected %0b (%s)", op.early_valid, expect_op, kind.name()));
    if (!(op.early_valid && expect_op)) return;
    check(op.early.kind == kind && (kind == OP_UNDO || int'(op.early.und) == und), $sformatf(
          "issued %s und %0d, expected %s und %0d",
          op.early.kind.name(),
          op.early.und,
          kind.name(),
          und
          ));
    kinds_seen[kind]++;

    // a whole-word write replaces the stored word without reading it
    entry.op.kind = kind;
    entry.op.und  = und;
    if (!entry.op.set) entry.op.flips = flips_of(pos_flips, und);
    pos_flips[und] = 0;
    for (int back = 1; back <= PosLatency; back++) begin
      if (last_issue.exists(und) && last_issue[und] == now - back) begin
        forwarded_ops[back]++;
        break;
      end
    end
    last_issue[und] = now;
    late_q.push_back(entry);
  endfunction

  // the late result against the model
  function automatic void check_late(longint now);
    late_t entry;
    model_result_t expected;
    if (!op.late_valid) return;
    if (late_q.size() == 0) begin
      check(1'b0, "late op with nothing issued");
      return;
    end
    entry = late_q.pop_front();
    check(entry.issue == now - PosLatency, $sformatf(
          "late op issued at %0d, now %0d", entry.issue, now));
    if (entry.op.kind == OP_UNDO) begin
      int found = -1;
      int und = int'(op.late.und);
      wide_t taken = wide_t'(model.get_residual(und)) - wide_t'(op.late.pos.residual);
      entry.op.und = und;
      foreach (undo_open[i]) begin
        if (found < 0 && undo_open[i].und == und) begin
          if (op.late.freeze == FRZ_NONE && undo_open[i].contribution == taken) found = i;
          if (op.late.freeze == FRZ_RESIDUAL_OVF && model.undo_overflows(
                  und, undo_open[i].contribution
              ))
            found = i;
          if (op.late.freeze == FRZ_POS_ECC) found = i;
        end
      end
      check(found >= 0, $sformatf("undo of und %0d took %0d, no logged fill matches", und, taken));
      if (found < 0) return;
      entry.op.delta_residual = -undo_open[found].contribution;
      undo_open.delete(found);
    end
    check(
        pos_corr_inc == (!entry.op.set && entry.op.flips == 1)
          && pos_uncorr_inc == (!entry.op.set && entry.op.flips >= 2),
        $sformatf(
        "%s und %0d: correction strobes %0b%0b with %0d flipped bits",
        entry.op.kind.name(),
        entry.op.und,
        pos_corr_inc,
        pos_uncorr_inc,
        entry.op.flips
        ));
    expected = model.apply(entry.op);
    check(op.late.kind == entry.op.kind && int'(op.late.und) == entry.op.und, $sformatf(
          "late %s und %0d, expected %s und %0d",
          op.late.kind.name(),
          op.late.und,
          entry.op.kind.name(),
          entry.op.und
          ));
    check(op.late.pos.residual == expected.residual && op.late.pos.net_hedge == expected.net_hedge,
          $sformatf(
          "%s und %0d: R %0d N %0d, expected R %0d N %0d",
          entry.op.kind.name(),
          entry.op.und,
          op.late.pos.residual,
          op.late.pos.net_hedge,
          expected.residual,
          expected.net_hedge
          ));
    check(op.late.freeze == expected.freeze, $sformatf(
          "%s und %0d: freeze %s, expected %s",
          entry.op.kind.name(),
          entry.op.und,
          op.late.freeze.name(),
          expected.freeze.name()
          ));
    if (entry.op.kind == OP_COMMIT) begin
      check(op.late.amount == entry.amount, "commit units not passed to late");
    end
    freeze_seen[expected.freeze]++;
  endfunction

  // verdict items, allocations and releases, after the pools were compared
  function automatic void update_pools(longint now);
    plan_t plan;
    for (int i = pool.size() - 1; i >= 0; i--) begin
      if (pool[i].state == 2 && pool[i].when == now) pool.delete(i);
    end
    if (!fill.valid) return;
    if (fill.item.kind == WIN_FILL) begin
      plan = plans[now];
      if (reject_of(plan) == REJ_NONE && plan.item.pending) begin
        pool.push_back('{int'(plan.item.line), plan.und,
                       contribution_of(plan.item, plan.hedge_units), 0, 0});
      end
      return;
    end
    foreach (pool[i]) begin
      if (pool[i].line == int'(fill.item.line) && pool[i].state == 0) begin
        if (fill.item.kind == WIN_ROLLBACK) begin
          pool[i].state = 1;
          pool[i].when  = now + 1;
          undo_open.push_back('{pool[i].und, pool[i].contribution});
        end else begin
          pool[i].state = -1;
        end
      end
    end
    for (int i = pool.size() - 1; i >= 0; i--) if (pool[i].state < 0) pool.delete(i);
  endfunction

  // rejected records and their events
  function automatic void check_rejects(longint now);
    plan_t plan;
    btw_reject_e reject;
    btw_event_t raised[$];
    int room;
    if (!(fill.valid && fill.item.kind == WIN_FILL) || pos_init_busy) return;
    plan   = plans[now];
    reject = reject_of(plan);
    if (reject == REJ_NONE) return;
    rejected_expected++;
    if (reject == REJ_OPT_UND_ECC) raised.push_back(index_lost_event(plan.item));
    raised.push_back(rejected_event(plan.item, reject));

    // The buffer passes one event on in every cycle in which it holds one,
    // and takes this record's events in order while they fit.
    room = EventBufferDepth - event_q.size() + int'(event_q.size() != 0);
    foreach (raised[i]) begin
      if (i < room) event_q.push_back(raised[i]);
      else overflow_due[now+1] = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    automatic longint now = cycle;
    if (!rst_n) begin
      forget_all();
    end else begin
      // lookup responses
      if (plans.exists(now) && plans[now].looked_up) begin
        automatic plan_t plan = plans[now];
        check(lkp.rsp_valid, "lookup not answered");
        if (lkp.rsp_valid) begin
          check(lkp.rsp.index_err == plan.index_err && lkp.rsp.units_err == plan.units_err,
                $sformatf(
                "option %0d: error flags %0b%0b, expected %0b%0b",
                plan.item.opt_id,
                lkp.rsp.index_err,
                lkp.rsp.units_err,
                plan.index_err,
                plan.units_err
                ));
          if (!plan.index_err) begin
            check(
                lkp.rsp.entry.index.valid == plan.valid
                  && int'(lkp.rsp.entry.index.und) == plan.und,
                $sformatf(
                "option %0d: index %0b/%0d, expected %0b/%0d",
                plan.item.opt_id,
                lkp.rsp.entry.index.valid,
                lkp.rsp.entry.index.und,
                plan.valid,
                plan.und
                ));
          end
          if (!plan.units_err) begin
            check(lkp.rsp.entry.hedge_units == plan.hedge_units, $sformatf(
                  "option %0d: units %h, expected %h",
                  plan.item.opt_id,
                  lkp.rsp.entry.hedge_units,
                  plan.hedge_units
                  ));
          end
        end
      end else if (!opt_init_busy) begin
        check(!lkp.rsp_valid, "lookup response without a request");
      end

      // option host port
      if (opt.valid && opt.ready) begin
        automatic opt_req_t request = opt_q.pop_front();
        if (request.write) begin
          opt_valid_m[request.id] = request.entry.index.valid;
          opt_und_m[request.id] = int'(request.entry.index.und);
          opt_units_m[request.id] = request.entry.hedge_units;
          opt_index_flips[request.id] = 0;
          opt_units_flips[request.id] = 0;
        end else begin
          opt_rsp_t response;
          response.due   = now + OptLookupLatency;
          response.entry = opt_model_entry(request.id);
          opt_read_seen(request.id, response.index_err, response.units_err);
          opt_rsp_q.push_back(response);
        end
      end
      if (opt_init_busy) check(!opt.ready, "option host request taken during init");
      if (opt.rsp_valid) begin
        if (opt_rsp_q.size() == 0) begin
          check(1'b0, "option read response without a read");
        end else begin
          automatic opt_rsp_t response = opt_rsp_q.pop_front();
          check(response.due == now, "option read response late");
          check(
              opt.rsp_index_err == response.index_err && opt.rsp_units_err == response.units_err
                && (response.index_err || opt.rsp_entry.index == response.entry.index)
                && (response.units_err || opt.rsp_entry.hedge_units == response.entry.hedge_units),
              $sformatf(
              "option read %h/%0b%0b, expected %h/%0b%0b",
              opt.rsp_entry,
              opt.rsp_index_err,
              opt.rsp_units_err,
              response.entry,
              response.index_err,
              response.units_err
              ));
        end
      end

      // offers this cycle
      if (host.op_valid && host.op_ready) void'(host_q.pop_front());

      check_pools();
      check_issue(now);
      check_late(now);
      check_rejects(now);
      update_pools(now);
      if (hop_done.valid) done_offer.push_back('{hop_done.op, now + 1});
      if (hop_start.valid) start_offer.push_back('{hop_start.op, now + 1});
      if (plans.exists(now)) plans.delete(now);

      // events
      if (evt.valid) begin
        if (event_q.size() == 0) begin
          check(1'b0, $sformatf("unexpected event %h", evt.event_data));
        end else begin
          automatic btw_event_t expected = event_q.pop_front();
          check(evt.event_data == expected, $sformatf(
                "event %h, expected %h", evt.event_data, expected));
        end
      end

      check(evt.overflow == overflow_due.exists(now), $sformatf(
            "event overflow %0b, expected %0b", evt.overflow, overflow_due.exists(now)));
      overflow_seen += int'(evt.overflow);
      if (overflow_due.exists(now)) overflow_due.delete(now);

      // counter strobes
      rejected_seen += int'(rejected_inc);
      undone_seen += int'(undone_inc);
      pos_corr_seen += int'(pos_corr_inc);
      pos_uncorr_seen += int'(pos_uncorr_inc);
      opt_corr_seen += int'(opt_corr_inc);
      opt_uncorr_seen += int'(opt_uncorr_inc);
    end
  end

  // tests
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_init();
    while (pos_init_busy || opt_init_busy) @(posedge clk);
    @(posedge clk);
    check(clear_next == NumUnderlyings, $sformatf(
          "%0d clears issued, expected %0d", clear_next, NumUnderlyings));
  endtask

  function automatic int failed_entries();
    int count = 0;
    foreach (pool[i]) if (pool[i].state != 0) count++;
    return count;
  endfunction

  // pending entries wait for their verdicts, which only the caller can send
  task automatic wait_idle();
    int guard = 0;
    while ((plans.size() > 0 || verdict_q.size() > 0 || host_q.size() > 0 || start_q.size() > 0
            || done_q.size() > 0 || start_offer.size() > 0 || done_offer.size() > 0
            || opt_q.size() > 0 || late_q.size() > 0 || opt_rsp_q.size() > 0 || event_q.size() > 0
            || failed_entries() > 0) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 5000, "units did not drain");
    wait_cycles(8);
  endtask

  task automatic commit_all_lines();
    wait_cycles(OptLookupLatency + 2);
    verdict_q.push_back(verdict_item(0, 1'b1));
    verdict_q.push_back(verdict_item(1, 1'b1));
    wait_idle();
    check(pool.size() == 0, "undo entries left after both lines committed");
  endtask

  task automatic write_option(int id, bit valid, int und, logic [UnitsWidth-1:0] hedge_units);
    btw_opt_entry_t entry;
    entry.index.valid = valid;
    entry.index.und   = UndWidth'(und);
    entry.hedge_units = hedge_units;
    opt_q.push_back('{cycle, 1'b1, id, entry});
  endtask

  task automatic read_option(int id);
    opt_q.push_back('{cycle, 1'b0, id, '0});
  endtask

  task automatic setup_options();
    for (int id = 0; id < TestOptions; id++) begin
      bit valid = $urandom_range(0, 15) != 0;
      int und = id < TestOptions / 2 ? id % HotUnds : $urandom_range(0, NumUnderlyings - 1);
      write_option(id, valid, und, random_units());
    end
    wait_idle();
    for (int id = 0; id < 16; id++) read_option($urandom_range(0, TestOptions - 1));
    wait_idle();
  endtask

  task automatic host_op(btw_op_kind_e kind, int und, longint value, longint net_hedge);
    btw_host_op_t host_op_data;
    host_op_data = '0;
    host_op_data.kind = kind;
    host_op_data.und = UndWidth'(und);
    host_op_data.value = value;
    host_op_data.net_hedge = NetHedgeWidth'(net_hedge);
    host_q.push_back('{cycle, host_op_data});
  endtask

  task automatic hedge_op(btw_op_kind_e kind, int und, longint hedge_units);
    btw_hedge_op_t hedge_op_data;
    hedge_op_data.kind = kind;
    hedge_op_data.und = UndWidth'(und);
    hedge_op_data.amount = OrderUnitsWidth'(hedge_units);
    if (kind inside {OP_COMMIT, OP_ABORT}) done_q.push_back('{cycle, hedge_op_data});
    else start_q.push_back('{cycle, hedge_op_data});
  endtask

  // an option on a given underlying with given units, for directed fills
  task automatic directed_option(int id, int und, logic [UnitsWidth-1:0] hedge_units);
    write_option(id, 1'b1, und, hedge_units);
    wait_idle();
  endtask

  // same-underlying fills at every distance the forwarding covers, mixed with host ops
  task automatic test_forwarding();
    directed_option(300, 5, 32'h0001_8000);
    directed_option(301, 5, 32'hfff0_0000);
    for (int gap = 1; gap <= PosLatency + 2; gap++) begin
      for (int k = 0; k < 6; k++) begin
        plan_fill(cycle + 4 + k * gap, fill_item(
                  k % 2, 1'b1, 300 + k % 2, k % 3 == 0, random_qty(), REJ_NONE));
      end
      wait_cycles(6 * gap + 6);
      host_op(OP_ADJUST, 5, 64'sd1 <<< 20, 0);
      host_op(OP_IOC, 5, -64'sd7, 0);
      hedge_op(OP_COMMIT, 5, 3);
      wait_cycles(2);
      verdict_q.push_back(verdict_item(gap % 2, gap % 3 != 0));
      wait_idle();
    end
    // a rollback while its fills are still in the multiplier
    for (int k = 0; k < 8; k++) begin
      plan_fill(cycle + 4 + k, fill_item(0, 1'b1, 300 + k % 2, k % 2 == 1, random_qty(), REJ_NONE));
    end
    wait_cycles(12);
    verdict_q.push_back(verdict_item(0, 1'b0));
    wait_idle();
    commit_all_lines();
  endtask

  // start and done messages wait behind a run of fills
  task automatic test_queues();
    for (int k = 0; k < 12; k++) begin
      plan_fill(cycle + 4 + k, fill_item(k % 2, 1'b1, 300 + k % 2, 1'b0, random_qty(), REJ_NONE));
    end
    hedge_op(OP_COMMIT, 5, -33'sd2);
    hedge_op(OP_START, 5, 33'sd4);
    hedge_op(OP_ABORT, 5, 33'sd4);
    hedge_op(OP_EVAL, 5, 0);
    host_op(OP_POS_READ, 5, 0, 0);
    wait_cycles(4);
    verdict_q.push_back(verdict_item(1, 1'b0));
    wait_idle();
    commit_all_lines();
  endtask

  // every op that can overflow, at both limits
  task automatic test_overflow();
    directed_option(302, 6, 32'h7fff_ffff);
    host_op(OP_POS_WRITE, 6, 64'sh7fff_ffff_ffff_0000, 48'sh7fff_ffff_fff0);
    plan_fill(cycle + 8, fill_item(0, 1'b1, 302, 1'b0, QtyMax, REJ_NONE));
    wait_cycles(12);
    hedge_op(OP_COMMIT, 6, -33'sd100);
    hedge_op(OP_COMMIT, 6, 33'sd100);
    host_op(OP_IOC, 6, -64'sd100, 0);
    host_op(OP_ADJUST, 6, 64'sd1 <<< 40, 0);
    wait_idle();
    verdict_q.push_back(verdict_item(0, 1'b0));
    wait_idle();
    host_op(OP_POS_WRITE, 6, 64'sh8000_0000_0000_0000, 48'sh8000_0000_0000);
    plan_fill(cycle + 8, fill_item(1, 1'b0, 302, 1'b1, QtyMax, REJ_NONE));
    wait_cycles(12);
    host_op(OP_ADJUST, 6, -64'sd1, 0);
    host_op(OP_IOC, 6, 64'sd5, 0);
    hedge_op(OP_COMMIT, 6, -33'sd1);
    host_op(OP_POS_WRITE, 6, 0, 0);
    wait_idle();
  endtask

  // single and double flips in the option table, the scrubber and the write-back race
  task automatic test_option_ecc();
    directed_option(310, 9, 32'h0002_0000);
    directed_option(311, 10, 32'hffff_0000);
    directed_option(312, 11, 32'h0000_4000);
    directed_option(313, 12, 32'h0003_0000);

    // single flips are corrected and written back, so a second lookup is clean
    flip_opt(310, 1'b1);
    flip_opt(311, 1'b0);
    plan_fill(cycle + 4, fill_item(0, 1'b1, 310, 1'b0, 10, REJ_NONE));
    plan_fill(cycle + 10, fill_item(0, 1'b1, 311, 1'b0, 10, REJ_NONE));
    wait_cycles(20);
    plan_fill(cycle + 4, fill_item(0, 1'b1, 310, 1'b1, 10, REJ_NONE));
    plan_fill(cycle + 10, fill_item(0, 1'b1, 311, 1'b1, 10, REJ_NONE));
    wait_idle();
    check(opt_corr_seen == opt_corr_expected, $sformatf(
          "option corrections %0d, expected %0d", opt_corr_seen, opt_corr_expected));

    // double flips reject the record, with the index lost or the underlying frozen
    flip_opt(312, 1'b1);
    flip_opt(312, 1'b1);
    flip_opt(313, 1'b0);
    flip_opt(313, 1'b0);
    plan_fill(cycle + 4, fill_item(1, 1'b1, 312, 1'b0, 10, REJ_NONE));
    plan_fill(cycle + 5, fill_item(1, 1'b1, 313, 1'b0, 10, REJ_NONE));
    plan_fill(cycle + 6, fill_item(1, 1'b1, 312, 1'b1, 11, REJ_NONE));
    wait_idle();
    read_option(312);
    read_option(313);
    wait_idle();
    write_option(312, 1'b1, 11, 32'h0000_4000);
    write_option(313, 1'b1, 12, 32'h0003_0000);
    wait_idle();

    // a host write after the lookup cancels the write-back of the old word
    flip_opt(310, 1'b0);
    plan_fill(cycle + 6, fill_item(0, 1'b1, 310, 1'b0, 3, REJ_NONE));
    begin
      btw_opt_entry_t entry;
      entry.index.valid = 1'b1;
      entry.index.und   = 10'd13;
      entry.hedge_units = 32'h0000_0100;
      opt_q.push_back('{cycle + 5, 1'b1, 310, entry});
    end
    wait_idle();
    read_option(310);
    plan_fill(cycle + 6, fill_item(0, 1'b1, 310, 1'b0, 3, REJ_NONE));
    wait_idle();

    // the scrubber corrects a single flip and counts a double one
    flip_opt(314, 1'b0);
    flip_opt(315, 1'b1);
    flip_opt(315, 1'b1);
    begin
      int corr_before = opt_corr_seen;
      int uncorr_before = opt_uncorr_seen;
      scrub_interval = 16'd1;
      wait_cycles(NumOptions + 64);
      scrub_interval = '0;
      wait_cycles(4);
      check(opt_corr_seen == corr_before + 1, $sformatf(
            "scrub corrections %0d, expected 1", opt_corr_seen - corr_before));
      check(opt_uncorr_seen == uncorr_before + 1, $sformatf(
            "scrub detections %0d, expected 1", opt_uncorr_seen - uncorr_before));
      opt_corr_expected += 1;
      opt_uncorr_expected += 1;
      opt_units_flips[314] = 0;
    end
    read_option(314);
    read_option(315);
    wait_idle();
    write_option(315, 1'b0, 0, 0);
    wait_idle();

    // The scrubber reads one word every interval, so single flips in
    // consecutive words ahead of it are corrected that far apart. Its address
    // is read from the unit only to place the flips.
    begin
      int first = (int'(u_opt_tbl.scrub_addr) + 8) % NumOptions;
      int interval = 7;
      longint seen_at[$];
      for (int k = 0; k < 4; k++) flip_opt((first + k) % NumOptions, k % 2 == 0);
      scrub_interval = 16'(interval);
      for (int c = 0; c < 16 * interval && seen_at.size() < 4; c++) begin
        @(posedge clk);
        if (opt_corr_inc) seen_at.push_back(cycle);
      end
      scrub_interval = '0;
      check(seen_at.size() == 4, $sformatf("scrub corrected %0d of 4 words", seen_at.size()));
      for (int k = 1; k < seen_at.size(); k++) begin
        check(seen_at[k] - seen_at[k-1] == interval, $sformatf(
              "scrub reads %0d cycles apart, expected %0d", seen_at[k] - seen_at[k-1], interval));
      end
      opt_corr_expected += seen_at.size();
      for (int k = 0; k < 4; k++) begin
        opt_index_flips[(first+k)%NumOptions] = 0;
        opt_units_flips[(first+k)%NumOptions] = 0;
      end
    end
    commit_all_lines();
  endtask

  // Index losses in consecutive cycles raise two events each. A run of 8, as
  // the replays of one failed frame, fits, and a longer run overflows.
  task automatic test_event_burst();
    directed_option(316, 14, 32'h0001_0000);
    flip_opt(316, 1'b1);
    flip_opt(316, 1'b1);
    for (int k = 0; k < FrameRecords; k++) begin
      plan_fill(cycle + 4 + k, fill_item(0, 1'b0, 316, 1'b0, k + 1, REJ_NONE));
    end
    wait_idle();
    check(overflow_seen == 0, $sformatf("a run of %0d index losses overflowed", FrameRecords));
    for (int k = 0; k < EventBufferDepth + 4; k++) begin
      plan_fill(cycle + 4 + k, fill_item(k % 2, 1'b0, 316, 1'b1, k + 1, REJ_NONE));
    end
    wait_idle();
    check(overflow_seen > 0, $sformatf(
          "a run of %0d index losses did not overflow", EventBufferDepth + 4));
    write_option(316, 1'b1, 14, 32'h0001_0000);
    wait_idle();
  endtask

  // read back every position through the ops, which the monitor compares with the model
  task automatic read_all_positions();
    for (int und = 0; und < NumUnderlyings; und++) host_op(OP_POS_READ, und, 0, 0);
    wait_idle();
  endtask

  task automatic random_phase(int cycles);
    traffic = 1'b1;
    wait_cycles(cycles);
    traffic = 1'b0;
    commit_all_lines();
  endtask

  task automatic check_counts();
    check(rejected_seen == rejected_expected, $sformatf(
          "rejected %0d, expected %0d", rejected_seen, rejected_expected));
    check(undone_seen == undone_expected, $sformatf(
          "undone %0d, expected %0d", undone_seen, undone_expected));
    check(pos_corr_seen == model.corr_count, $sformatf(
          "position corrections %0d, expected %0d", pos_corr_seen, model.corr_count));
    check(pos_uncorr_seen == model.uncorr_count, $sformatf(
          "position detections %0d, expected %0d", pos_uncorr_seen, model.uncorr_count));
    check(opt_corr_seen == opt_corr_expected, $sformatf(
          "option corrections %0d, expected %0d", opt_corr_seen, opt_corr_expected));
    check(opt_uncorr_seen == opt_uncorr_expected, $sformatf(
          "option detections %0d, expected %0d", opt_uncorr_seen, opt_uncorr_expected));
    check(dep.pending == '0 && dep.failed == '0, "undo pools not empty");
  endtask

  initial begin
    int random_cycles;
    process::self().srandom(seed_from_args());
    model = new();
    model.reset();
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;

    // reset, with requests waiting from its first cycle on
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    host_op(OP_EVAL, 1, 0, 0);
    wait_init();
    setup_options();

    test_forwarding();
    test_queues();
    test_overflow();
    test_option_ecc();
    test_event_burst();

    opt_flip_percent = 3;
    random_phase(random_cycles);
    check_counts();

    // reset in the middle of traffic, then a request in the first cycle after it
    traffic = 1'b1;
    wait_cycles(500);
    @(negedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    traffic = 1'b0;
    wait_cycles(2);
    host_q.delete();
    start_q.delete();
    done_q.delete();
    opt_q.delete();
    @(negedge clk);
    rst_n <= 1'b1;
    host_op(OP_ADJUST, 2, 64'sd12345, 0);
    write_option(1, 1'b1, 2, 32'h0001_0000);
    wait_init();
    wait_idle();
    setup_options();
    opt_flip_percent = 0;
    random_phase(random_cycles / 4);

    read_all_positions();
    check_counts();

    $display(
        "ops: fill %0d undo %0d commit %0d abort %0d start %0d eval %0d host %0d",
        kinds_seen[OP_FILL], kinds_seen[OP_UNDO], kinds_seen[OP_COMMIT], kinds_seen[OP_ABORT],
        kinds_seen[OP_START], kinds_seen[OP_EVAL],
        kinds_seen[OP_ADJUST] + kinds_seen[OP_IOC] + kinds_seen[OP_POS_WRITE] + kinds_seen[OP_POS_READ] + kinds_seen[OP_LOT_WRITE] + kinds_seen[OP_LOT_READ] + kinds_seen[OP_UNFREEZE]);
    $display("forwarded at distance 1..4: %0d %0d %0d %0d", forwarded_ops[1], forwarded_ops[2],
             forwarded_ops[3], forwarded_ops[4]);
    $display("freezes: pos ecc %0d, residual %0d, net %0d, option ecc %0d",
             freeze_seen[FRZ_POS_ECC], freeze_seen[FRZ_RESIDUAL_OVF], freeze_seen[FRZ_NET_OVF],
             freeze_seen[FRZ_OPT_ECC]);
    check(
        forwarded_ops[1] > 0 && forwarded_ops[2] > 0 && forwarded_ops[3] > 0
          && forwarded_ops[4] > 0,
        "a forwarding distance was never exercised");
    check(
        freeze_seen[FRZ_POS_ECC] > 0 && freeze_seen[FRZ_RESIDUAL_OVF] > 0
          && freeze_seen[FRZ_NET_OVF] > 0 && freeze_seen[FRZ_OPT_ECC] > 0,
        "a freeze reason was never exercised");
    check(pos_corr_seen > 0 && undo_ops > 0, "no correction or undo exercised");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "pos_mac unit test failed");
    $finish;
  end

endmodule
