`timescale 1ns / 1ps

// model records and helpers keep whole structs, of which only some fields are compared
// verilator lint_off UNUSEDSIGNAL
module btw_orders_tb;
  import btw_pkg::*;

  parameter bit Coalesce = 1'b1;

  localparam int PoolSize = 6;
  localparam int ResponseLatency = 11;
  localparam int StampLag = 7;
  localparam int HistoryDepth = 64;
  localparam int Never = -1000;
  localparam int FifoCode = UndWidth + secded_check_bits(UndWidth);
  localparam int FifoTop = FifoCode - 1;
  localparam int EccRound = 12;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // unit connections
  btw_dec_if dec ();
  btw_ord_if ord ();
  btw_hop_if hop_start ();
  btw_hop_if hop_done ();
  btw_dep_if dep ();
  btw_evt_if evt ();
  btw_evt_if evt_queue ();

  logic gap_inhibit;
  logic host_inhibit;
  logic kill;
  logic arm;
  logic armed;
  logic clordid_write;
  logic [ClOrdIdWidth-1:0] clordid_value;
  logic [ClOrdIdWidth-1:0] clordid_next;
  logic init_busy;
  logic corr_inc;
  logic uncorr_inc;
  btw_tpl_cfg_t tpl;
  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tvalid;
  logic m_tlast;
  logic m_tuser;
  logic m_tready;
  logic msg_in_flight;
  logic committed_inc;
  logic aborted_inc;

  btw_hedge_q #(
      .Coalesce(Coalesce)
  ) u_hedge_q (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec          (dec),
      .ord          (ord),
      .hop          (hop_start),
      .evt          (evt_queue),
      .gap_inhibit  (gap_inhibit),
      .host_inhibit (host_inhibit),
      .kill         (kill),
      .arm          (arm),
      .armed        (armed),
      .clordid_write(clordid_write),
      .clordid_value(clordid_value),
      .clordid_next (clordid_next),
      .init_busy    (init_busy),
      .corr_inc     (corr_inc),
      .uncorr_inc   (uncorr_inc)
  );

  btw_tx_build u_tx_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord          (ord),
      .dep          (dep),
      .hop          (hop_done),
      .kill         (kill),
      .tpl          (tpl),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tvalid     (m_tvalid),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .m_tready     (m_tready),
      .evt          (evt),
      .msg_in_flight(msg_in_flight),
      .committed_inc(committed_inc),
      .aborted_inc  (aborted_inc)
  );

  // results
  int cycle;
  int checks;
  int errors;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 50) $display("cycle %0d: FAIL %s", cycle, what);
    end
  endtask

  // stimulus knobs
  int p_decision;
  int p_order;
  int p_ready;
  int p_kill;
  int p_arm;
  int p_inhibit;
  int p_dep_alloc;
  int p_dep_resolve;
  int p_dep_fail;
  int p_reconfigure;
  int fixed_length;
  bit wide_pool;
  bit traffic;
  int ecc_slack;
  int pool[PoolSize];

  // inputs driven for the current cycle
  bit drive_rst_n;
  bit drive_kill;
  bit drive_arm;
  bit drive_ready;
  bit drive_gap;
  bit drive_host;
  bit drive_inflight_busy;
  bit drive_dec_valid;
  btw_decision_t drive_decision;

  // lot unit stand-in: start count history, in-flight register, op responses
  typedef struct {
    int due;
    btw_op_kind_e kind;
    int und;
  } response_t;

  response_t responses[$];
  int count_history[HistoryDepth];
  bit lot_inflight;
  int inflight_clear_at;

  // undo log stand-in
  typedef enum int {
    DEP_FREE,
    DEP_PENDING,
    DEP_FAILED
  } dep_state_e;

  dep_state_e dep_state[UndoEntries];
  int dep_until[UndoEntries];

  // queue model
  typedef struct packed {
    logic                     sell;
    logic [OrderQtyWidth-1:0] qty;
    logic [InstrWidth-1:0]    instrument;
  } word_t;

  bit q_valid[NumUnderlyings];
  bit q_queued[NumUnderlyings];
  word_t q_word[NumUnderlyings];
  int q_enq_time[NumUnderlyings];
  int limbo_until[NumUnderlyings];
  bit wait_abort[NumUnderlyings];
  int fifo[$];
  int ready_at;
  int drain_until;
  bit m_armed;
  int m_count;
  int m_last_und;
  logic [ClOrdIdWidth-1:0] m_clordid;

  // start expected for the next cycle
  bit cand_valid;
  bit cand_must;
  bit cand_eval;
  int cand_und;
  word_t cand_word;
  bit started_now;
  btw_order_t started_order;

  // egress model
  bit boot;
  bit boot_wait;
  bit msg_active;
  bit hold_active;
  btw_order_t msg_order;
  logic [7:0] msg_bytes[TplBytes];
  int msg_length;
  int msg_beat;
  int msg_last_beat;
  bit [UndoEntries-1:0] msg_set;
  bit abort_req;
  int abort_reason;
  int hold_cycles;

  // expected outputs for the next cycle
  bit exp_valid;
  logic [63:0] exp_data;
  logic [7:0] exp_keep;
  bit exp_last;
  bit exp_user;
  bit exp_done;
  bit exp_commit;
  logic [3:0] exp_reason;
  btw_order_t exp_order;

  // coverage of the cases the test must reach
  int cov_replace;
  int cov_withdraw;
  int cov_stale;
  int cov_wait_discard;
  int cov_held;
  int cov_disarmed;
  int cov_void;
  int cov_eval;
  int cov_bypass_exact;
  int cov_head_exact;
  int cov_commit;
  int cov_abort_dep;
  int cov_abort_kill;
  int cov_kill_last;
  int cov_dep_hold;
  int cov_boot;
  int cov_straddle[4][2];
  bit cov_length[TplBytes+1];
  int corr_seen;
  int uncorr_seen;
  int rebuild_seen;
  int rebuild_at;
  int rebuild_pauses;
  int starts_seen[NumUnderlyings];
  int evals_seen[NumUnderlyings];

  // helpers
  function automatic int max2(input int a, input int b);
    return a > b ? a : b;
  endfunction

  function automatic logic signed [OrderUnitsWidth-1:0] signed_units(input word_t word);
    return word.sell ? OrderUnitsWidth'(word.qty) : -OrderUnitsWidth'(word.qty);
  endfunction

  function automatic int stamp_at(input int at);
    return count_history[(at+HistoryDepth)%HistoryDepth];
  endfunction

  function automatic int pick_und();
    int roll;
    roll = $urandom_range(99);
    if (wide_pool && roll < 20) return $urandom_range(NumUnderlyings - 1);
    if (roll < 35) return m_last_und;
    if (roll < 45 && fifo.size() != 0) return fifo[0];
    return pool[$urandom_range(PoolSize-1)];
  endfunction

  // message composition, written from the template rules
  function automatic void compose(input btw_order_t order);
    btw_field_cfg_t cfg[4];
    logic [31:0] value[4];
    int size;
    int position;
    cfg[0] = tpl.side;
    cfg[1] = tpl.qty;
    cfg[2] = tpl.clordid;
    cfg[3] = tpl.instrument;
    value[0] = {24'h0, order.sell ? tpl.sell_code : tpl.buy_code};
    value[1] = order.qty;
    value[2] = order.clordid;
    value[3] = order.instrument;
    msg_length = int'(tpl.length);
    for (int i = 0; i < TplBytes; i++) msg_bytes[i] = tpl.bytes[i];
    for (int f = 0; f < 4; f++) begin
      if (!cfg[f].enable) continue;
      size = f == 0 ? 1 : 4;
      for (int p = 0; p < size; p++) begin
        position = int'(cfg[f].offset) + p;
        if (position >= msg_length) continue;
        if (cfg[f].little_endian) msg_bytes[position] = value[f][8*p+:8];
        else msg_bytes[position] = value[f][8*(size-1-p)+:8];
      end
      if (f != 0 && int'(cfg[f].offset) % 8 > 4 && int'(cfg[f].offset) + 3 < msg_length)
        cov_straddle[f][cfg[f].little_endian]++;
    end
    msg_last_beat = (msg_length - 1) / 8;
  endfunction

  function automatic void data_beat(input int beat, input bit last);
    int count;
    count = last ? msg_length - 8 * beat : 8;
    exp_valid = 1'b1;
    exp_last = last;
    exp_user = 1'b0;
    exp_data = '0;
    exp_keep = '0;
    for (int j = 0; j < count; j++) begin
      exp_data[8*j+:8] = msg_bytes[8*beat+j];
      exp_keep[j] = 1'b1;
    end
  endfunction

  function automatic void abort_beat();
    exp_valid = 1'b1;
    exp_last  = 1'b1;
    exp_user  = 1'b1;
    exp_data  = '0;
    exp_keep  = 8'h01;
  endfunction

  // template for the next arm
  task automatic new_template();
    btw_field_cfg_t cfg;
    int length;
    length = fixed_length != 0 ? fixed_length : $urandom_range(TplBytes, 9);
    tpl.length = 8'(length);
    for (int i = 0; i < TplBytes; i++) tpl.bytes[i] = 8'($urandom);
    tpl.buy_code  = 8'($urandom);
    tpl.sell_code = 8'($urandom);
    for (int f = 0; f < 4; f++) begin
      cfg.enable = $urandom_range(99) < 90;
      cfg.little_endian = 1'($urandom);
      case ($urandom_range(
          3
      ))
        0: cfg.offset = 7'($urandom_range(TplBytes - 1));
        1: cfg.offset = 7'(8 * $urandom_range((length - 4) / 8) + $urandom_range(7, 5));
        default: cfg.offset = 7'($urandom_range(length - 1));
      endcase
      case (f)
        0: tpl.side = cfg;
        1: tpl.qty = cfg;
        2: tpl.clordid = cfg;
        default: tpl.instrument = cfg;
      endcase
    end
  endtask

  // model reset, as the block leaves reset
  task automatic reset_model();
    for (int u = 0; u < NumUnderlyings; u++) begin
      q_valid[u] = 1'b0;
      q_queued[u] = 1'b0;
      limbo_until[u] = Never;
      wait_abort[u] = 1'b0;
    end
    fifo.delete();
    ready_at = Never;
    drain_until = Never;
    m_armed = 1'b0;
    m_count = 0;
    m_last_und = 0;
    m_clordid = '0;
    cand_valid = 1'b0;
    cand_must = 1'b0;
    boot = 1'b1;
    boot_wait = 1'b1;
    msg_active = 1'b0;
    abort_req = 1'b0;
    exp_valid = 1'b0;
    exp_done = 1'b0;
    responses.delete();
    for (int i = 0; i < HistoryDepth; i++) count_history[i] = 0;
    lot_inflight = 1'b0;
    inflight_clear_at = Never;
    for (int i = 0; i < UndoEntries; i++) dep_state[i] = DEP_FREE;
  endtask

  // queue model operations
  task automatic enqueue(input int und, input word_t word);
    q_queued[und] = 1'b1;
    q_valid[und] = 1'b1;
    q_word[und] = word;
    q_enq_time[und] = cycle;
    if (fifo.size() == 0)
      ready_at = cycle >= drain_until ? cycle : max2(cycle + 4, drain_until + 2);
    fifo.push_back(und);
  endtask

  // the front leaves at cycle at; withdrawn entries behind it drain one a cycle
  task automatic pop_front(input int at, input bit in_head);
    int base;
    int skipped;
    int und;
    int popped  [$];
    base = in_head || at > drain_until ? at : drain_until + 1;
    und = fifo.pop_front();
    q_queued[und] = 1'b0;
    q_valid[und] = 1'b0;
    popped.push_back(und);
    skipped = 0;
    while (Coalesce && fifo.size() != 0 && !q_valid[fifo[0]]) begin
      und = fifo.pop_front();
      q_queued[und] = 1'b0;
      popped.push_back(und);
      skipped++;
    end
    drain_until = base + skipped;
    foreach (popped[i]) limbo_until[popped[i]] = drain_until;
    if (fifo.size() != 0) ready_at = max2(q_enq_time[fifo[0]] + 4, drain_until + 2);
  endtask

  task automatic apply_decision(input btw_decision_t d);
    int und;
    bit reply;
    bit held;
    word_t word;
    und   = int'(d.und);
    reply = d.kind == OP_ABORT && wait_abort[und];
    if (d.kind == OP_ABORT) wait_abort[und] = 1'b0;
    if (drive_kill) return;
    if (und == m_last_und && int'(d.start_count) != m_count) begin
      cov_stale++;
      return;
    end
    if (wait_abort[und] && !reply) begin
      cov_wait_discard++;
      return;
    end
    word = '{sell: d.sell, qty: d.qty, instrument: d.instrument};
    if (Coalesce) begin
      if (d.order) begin
        if (q_queued[und]) begin
          q_word[und]  = word;
          q_valid[und] = 1'b1;
          cov_replace++;
        end else begin
          enqueue(und, word);
        end
      end else if (q_queued[und]) begin
        q_valid[und] = 1'b0;
        cov_withdraw++;
        if (fifo[0] == und) pop_front(cycle, 1'b0);
      end
    end else if (!m_armed) begin
      cov_disarmed++;
    end else begin
      held = q_queued[und] || (hold_active && int'(msg_order.und) == und);
      if (held) begin
        if (q_queued[und] && (d.kind == OP_UNDO || d.kind == OP_ABORT)) begin
          q_valid[und] = 1'b0;
          cov_void++;
        end else begin
          cov_held++;
        end
      end else if (d.order) begin
        enqueue(und, word);
      end
    end
  endtask

  // the order or evaluation the queue may or must issue next cycle
  task automatic find_candidate(input bit busy_now);
    bit ok;
    cand_valid = 1'b0;
    cand_must = 1'b0;
    ok = m_armed && !drive_gap && !drive_host && !drive_kill && !busy_now && !exp_done &&
        !drive_inflight_busy;
    if (!ok || fifo.size() == 0) return;
    cand_und = fifo[0];
    if (wait_abort[cand_und]) return;
    cand_valid = 1'b1;
    cand_eval  = !q_valid[cand_und];
    cand_word  = q_word[cand_und];
    cand_must  = cycle >= ready_at + ecc_slack;
  endtask

  // step 1: compare this cycle's outputs with what the model expected
  task automatic check_outputs();
    bit eval_seen;
    started_now = 1'b0;

    check(m_tvalid == exp_valid, $sformatf("tvalid %0b, expected %0b", m_tvalid, exp_valid));
    if (m_tvalid && exp_valid) begin
      check(m_tlast == exp_last && m_tuser == exp_user && m_tkeep == exp_keep, $sformatf(
            "beat flags last %0b user %0b keep %h, expected %0b %0b %h",
            m_tlast,
            m_tuser,
            m_tkeep,
            exp_last,
            exp_user,
            exp_keep
            ));
      for (int j = 0; j < 8; j++)
      if (exp_keep[j])
        check(m_tdata[8*j+:8] == exp_data[8*j+:8], $sformatf(
              "byte %0d of beat %0d is %h, expected %h",
              j,
              msg_beat,
              m_tdata[8*j+:8],
              exp_data[8*j+:8]
              ));
    end

    // completion
    check(ord.done == exp_done && hop_done.valid == exp_done && evt.valid == exp_done,
          "completion strobes");
    check(committed_inc == (exp_done && exp_commit) && aborted_inc == (exp_done && !exp_commit),
          "completion counters");
    if (exp_done && ord.done) begin
      check(ord.done_commit == exp_commit && int'(ord.done_und) == int'(exp_order.und),
            "done outcome");
      check(
          hop_done.op.kind == (exp_commit ? OP_COMMIT : OP_ABORT) &&
                hop_done.op.und == exp_order.und && hop_done.op.amount == exp_order.amount,
          "commit or abort op");
      check(
          evt.event_data.w0 == {
            exp_commit ? EVT_MSG_COMMIT : EVT_MSG_ABORT, exp_reason, 10'h0, exp_order.und
            } && evt.event_data.w1 == exp_order.clordid &&
                evt.event_data.w2 == exp_order.amount[31:0] &&
                evt.event_data.w3 == exp_order.instrument,
          $sformatf(
          "event %h %h %h %h",
          evt.event_data.w0,
          evt.event_data.w1,
          evt.event_data.w2,
          evt.event_data.w3
          ));
      if (!exp_commit) wait_abort[int'(exp_order.und)] = 1'b1;
    end

    // starts and evaluations
    eval_seen = hop_start.valid && hop_start.op.kind == OP_START && !ord.start;
    if (ord.start || eval_seen) begin
      check(cand_valid, "start or evaluation not allowed");
      if (cand_valid) begin
        check(eval_seen == cand_eval, $sformatf(
              "issued %s, expected %s", eval_seen ? "eval" : "start", cand_eval ? "eval" : "start"
              ));
        check(int'(hop_start.op.und) == cand_und, $sformatf(
              "op for underlying %0d, expected %0d", hop_start.op.und, cand_und));
        if (ord.start) begin
          check(
              int'(ord.order.und) == cand_und && ord.order.sell == cand_word.sell &&
                    ord.order.qty == cand_word.qty &&
                    ord.order.amount == signed_units(
              cand_word
              ) && ord.order.instrument == cand_word.instrument && ord.order.clordid == m_clordid,
              $sformatf(
              "order und %0d qty %0d id %0d, expected %0d %0d %0d",
              ord.order.und,
              ord.order.qty,
              ord.order.clordid,
              cand_und,
              cand_word.qty,
              m_clordid
              ));
          check(
              hop_start.valid && hop_start.op.kind == OP_START &&
                    hop_start.op.amount == signed_units(
              cand_word), "start op");
          check(
              dec.inflight_set && int'(dec.inflight.und) == cand_und &&
                    dec.inflight.amount == signed_units(
              cand_word), "in-flight order");
          started_now = 1'b1;
          started_order = ord.order;
          m_last_und = cand_und;
          m_count = (m_count + 1) % (1 << StartCountWidth);
          responses.push_back('{due: cycle + ResponseLatency, kind: OP_START, und: cand_und});
        end else begin
          cov_eval++;
          responses.push_back('{due: cycle + ResponseLatency, kind: OP_START, und: cand_und});
        end
        if (cand_must) begin
          if (ready_at == cycle - 1 && q_enq_time[cand_und] == cycle - 1) cov_bypass_exact++;
          else cov_head_exact++;
        end
        pop_front(cycle - 1, 1'b1);
      end
    end else begin
      check(!cand_must, $sformatf("start of underlying %0d missed", cand_und));
      check(!hop_start.valid && !dec.inflight_set, "op or in-flight set without a start");
    end

    check(msg_in_flight == (msg_active || started_now) && ord.busy == (msg_active || boot),
          "message in flight and busy");
    check(armed == m_armed, "armed");
    check(clordid_next == m_clordid, "next client order id");
    check(!init_busy, "init_busy");
    if (corr_inc) corr_seen++;
    if (uncorr_inc) uncorr_seen++;
    if (ord.start) starts_seen[int'(ord.order.und)]++;
    if (eval_seen) evals_seen[int'(hop_start.op.und)]++;
    if (evt_queue.valid) begin
      rebuild_seen++;
      rebuild_at = cycle;
      rebuild_pauses = 0;
      check(
          evt_queue.event_data.w0 == {8'(EVT_QUEUE_REBUILD), 24'h0} &&
                evt_queue.event_data.w1 == '0 && evt_queue.event_data.w2 == '0 &&
                evt_queue.event_data.w3 == '0,
          $sformatf("rebuild event %h", evt_queue.event_data.w0));
    end
  endtask

  // step 2: inputs for this cycle
  task automatic drive_inputs();
    int und;
    bit idle;
    drive_dec_valid = 1'b0;
    drive_kill = 1'b0;
    drive_arm = 1'b0;
    clordid_write = 1'b0;

    // egress backpressure
    drive_ready = $urandom_range(99) < p_ready;

    // controller
    idle = !msg_active && !boot && !started_now;
    if (traffic && drive_rst_n) begin
      if ($urandom_range(999) < p_kill) drive_kill = 1'b1;
      else if (exp_valid && exp_last && !exp_user && !drive_ready && msg_active && $urandom_range(
              99
          ) < 2 * p_kill)
        drive_kill = 1'b1;
      if (!m_armed && !drive_kill && idle && $urandom_range(99) < p_reconfigure) begin
        new_template();
        if ($urandom_range(1) == 1) begin
          clordid_write = 1'b1;
          clordid_value = $urandom_range(3) == 0 ? 32'hffff_fff0 + $urandom_range(15) : $urandom;
        end
      end else if (!m_armed && !drive_kill && $urandom_range(99) < p_arm) begin
        drive_arm = 1'b1;
      end
      if ($urandom_range(99) < p_inhibit) drive_gap = !drive_gap && $urandom_range(2) == 0;
      if ($urandom_range(99) < p_inhibit) drive_host = !drive_host && $urandom_range(3) == 0;
    end

    // lot unit stand-in
    drive_inflight_busy = lot_inflight;
    if (traffic && drive_rst_n) begin
      if (responses.size() != 0 && responses[0].due <= cycle) begin
        response_t r;
        r = responses.pop_front();
        drive_dec_valid = 1'b1;
        drive_decision = random_decision(r.kind, r.und);
      end else if ($urandom_range(99) < p_decision) begin
        und = pick_und();
        drive_dec_valid = 1'b1;
        case ($urandom_range(
            9
        ))
          0: drive_decision = random_decision(OP_UNDO, und);
          1: drive_decision = random_decision(OP_EVAL, und);
          2: drive_decision = random_decision(OP_ADJUST, und);
          default: drive_decision = random_decision(OP_FILL, und);
        endcase
      end
    end

    // undo log stand-in
    if (traffic) begin
      bit allocated;
      allocated = 1'b0;
      for (int i = 0; i < UndoEntries; i++) begin
        case (dep_state[i])
          DEP_PENDING:
          if ($urandom_range(99) < p_dep_resolve) begin
            if ($urandom_range(99) < p_dep_fail) begin
              dep_state[i] = DEP_FAILED;
              dep_until[i] = cycle + $urandom_range(6, 1);
            end else begin
              dep_state[i] = DEP_FREE;
            end
          end
          DEP_FAILED: if (cycle >= dep_until[i]) dep_state[i] = DEP_FREE;
          default:
          if (!allocated && $urandom_range(99) < p_dep_alloc) begin
            allocated = 1'b1;
            dep_state[i] = DEP_PENDING;
            dep.und[i] =
                UndWidth'(fifo.size() != 0 && $urandom_range(1) == 1 ? fifo[0] : pick_und());
          end
        endcase
      end
    end
    for (int i = 0; i < UndoEntries; i++) begin
      dep.pending[i] = dep_state[i] == DEP_PENDING;
      dep.failed[i]  = dep_state[i] == DEP_FAILED;
    end

    rst_n = drive_rst_n;
    kill = drive_kill;
    arm = drive_arm;
    m_tready = drive_ready;
    gap_inhibit = drive_gap;
    host_inhibit = drive_host;
    dec.inflight_busy = drive_inflight_busy;
    dec.valid = drive_dec_valid;
    dec.decision = drive_decision;
  endtask

  function automatic btw_decision_t random_decision(input btw_op_kind_e kind, input int und);
    btw_decision_t d;
    d.kind  = kind;
    d.und   = UndWidth'(und);
    d.order = $urandom_range(99) < p_order;
    if (limbo_until[und] >= cycle) d.order = 1'b0;
    d.sell = 1'($urandom);
    d.lots = LotWidth'($urandom);
    d.qty = $urandom_range(3) == 0 ? $urandom : $urandom_range(1 << 20, 1);
    d.amount = d.sell ? OrderUnitsWidth'(d.qty) : -OrderUnitsWidth'(d.qty);
    d.instrument = $urandom;
    d.start_count = StartCountWidth'(stamp_at(cycle - StampLag));
    return d;
  endfunction

  // step 3: advance the model over this cycle
  task automatic model_step();
    bit accept;
    bit out_free;
    bit final_shown;
    bit busy_now;
    bit msg_live;
    bit pending_any;
    bit failed_any;
    bit kill_hit;
    bit dep_hit;
    bit abort;
    bit next_done;

    if (!rst_n) begin
      reset_model();
      return;
    end

    accept = exp_valid && m_tready;
    out_free = !exp_valid || m_tready;
    final_shown = exp_valid && exp_last;
    busy_now = boot || msg_active || started_now;
    hold_active = msg_active || started_now;
    next_done = 1'b0;

    // egress
    if (boot) begin
      if (boot_wait) boot_wait = 1'b0;
      else if (!exp_valid) abort_beat();
      else if (accept) begin
        boot = 1'b0;
        exp_valid = 1'b0;
        cov_boot++;
      end
    end else begin
      if (started_now) begin
        msg_active = 1'b1;
        msg_order  = started_order;
        compose(started_order);
        msg_beat = 0;
        abort_req = 1'b0;
        abort_reason = 0;
        hold_cycles = 0;
        for (int i = 0; i < UndoEntries; i++)
        msg_set[i] = dep.und[i] == started_order.und && (dep.pending[i] || dep.failed[i]);
      end
      msg_live = (msg_active && !final_shown) || started_now;
      pending_any = |(msg_set & dep.pending);
      failed_any = |(msg_set & dep.failed);
      kill_hit = kill && msg_live;
      dep_hit = failed_any && msg_live;
      if (kill && msg_active && final_shown && !exp_user) cov_kill_last++;
      if (msg_live && !abort_req && (kill_hit || dep_hit)) abort_reason = dep_hit ? 1 : 2;
      abort = abort_req || kill_hit || dep_hit;
      if (msg_live && out_free) begin
        if (abort) begin
          abort_beat();
          abort_req = 1'b0;
        end else if (msg_beat != msg_last_beat) begin
          data_beat(msg_beat, 1'b0);
          msg_beat++;
        end else if (!pending_any) begin
          data_beat(msg_beat, 1'b1);
          if (hold_cycles != 0) cov_dep_hold++;
        end else begin
          exp_valid = 1'b0;
          hold_cycles++;
        end
      end else if (msg_live) begin
        if (abort) abort_req = 1'b1;
      end else if (accept) begin
        exp_valid = 1'b0;
      end
      if (accept && final_shown && msg_active) begin
        next_done  = 1'b1;
        exp_commit = !exp_user;
        exp_reason = exp_user ? 4'(abort_reason) : 4'h0;
        exp_order  = msg_order;
        msg_active = 1'b0;
        if (exp_commit) begin
          cov_commit++;
          cov_length[msg_length] = 1'b1;
        end else if (abort_reason == 1) cov_abort_dep++;
        else cov_abort_kill++;
      end
      msg_set = msg_set & (dep.pending | dep.failed);
    end

    // decision, then kill and arm
    if (dec.valid) apply_decision(dec.decision);
    if (kill) begin
      for (int u = 0; u < NumUnderlyings; u++) begin
        q_valid[u] = 1'b0;
        q_queued[u] = 1'b0;
        limbo_until[u] = Never;
      end
      fifo.delete();
      drain_until = cycle;
    end

    find_candidate(busy_now);

    if (kill) m_armed = 1'b0;
    else if (arm) m_armed = 1'b1;
    if (exp_done && exp_commit) m_clordid = m_clordid + 1'b1;
    if (clordid_write) m_clordid = clordid_value;

    // lot unit stand-in: the in-flight register and its start count
    count_history[(cycle + 1) % HistoryDepth] = count_history[cycle % HistoryDepth] +
        int'(dec.inflight_set);
    count_history[(cycle+1)%HistoryDepth] %= 1 << StartCountWidth;
    if (dec.inflight_set) begin
      lot_inflight = 1'b1;
      inflight_clear_at = Never;
    end
    if (hop_done.valid) begin
      inflight_clear_at = cycle + $urandom_range(6, 1);
      responses.push_back('{due: cycle + ResponseLatency, kind: hop_done.op.kind,
                          und: int'(hop_done.op.und)});
    end
    if (cycle + 1 == inflight_clear_at) lot_inflight = 1'b0;

    exp_done = next_done;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      check_outputs();
      drive_inputs();
      model_step();
      cycle++;
    end
  endtask

  // one cycle with an arm or a kill forced on top of the drawn inputs
  task automatic control_cycle(input bit with_arm, input bit with_kill);
    @(negedge clk);
    check_outputs();
    drive_inputs();
    if (with_arm) drive_arm = 1'b1;
    if (with_kill) drive_kill = 1'b1;
    arm  = drive_arm;
    kill = drive_kill;
    model_step();
    cycle++;
  endtask

  // bit flips in the RAM models
  task automatic flip_order_bits(input int und, input int first, input int second);
    int row;
    int addr;
    row  = und / 128;
    addr = und % 128;
    case (row)
      0: begin
        u_hedge_q.u_order_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr][first] ^= 1'b1;
        if (second >= 0)
          u_hedge_q.u_order_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr][second] ^= 1'b1;
      end
      1: begin
        u_hedge_q.u_order_ram.g_macro.g_row[1].g_col[0].u_macro.mem[addr][first] ^= 1'b1;
        if (second >= 0)
          u_hedge_q.u_order_ram.g_macro.g_row[1].g_col[0].u_macro.mem[addr][second] ^= 1'b1;
      end
      default: $fatal(1, "flip_order_bits: underlying %0d is outside rows 0 and 1", und);
    endcase
  endtask

  // flip the FIFO words that hold und; stale copies are never read again
  task automatic flip_fifo_bits(input int und, input int first, input int second, output int hits);
    hits = 0;
    for (int addr = 0; addr < 128; addr++) begin
      if (int'(u_hedge_q.u_fifo_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr][UndWidth-1:0]) == und) begin
        u_hedge_q.u_fifo_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr][first] ^= 1'b1;
        if (second >= 0)
          u_hedge_q.u_fifo_ram.g_macro.g_row[0].g_col[0].u_macro.mem[addr][second] ^= 1'b1;
        hits++;
      end
    end
  endtask

  // kill, wait until the egress is idle, then load a new template
  task automatic reconfigure();
    int saved_kill;
    int saved_arm;
    saved_kill = p_kill;
    saved_arm = p_arm;
    p_arm = 0;
    p_kill = 1000;
    run_cycles(1);
    p_kill = 0;
    while (msg_active || boot) run_cycles(1);
    new_template();
    run_cycles(1);
    p_kill = saved_kill;
    p_arm  = saved_arm;
  endtask

  task automatic set_knobs(input int decision, input int order, input int ready,
                           input int kill_rate, input int inhibit, input int dep_alloc,
                           input int dep_fail);
    p_decision = decision;
    p_order = order;
    p_ready = ready;
    p_kill = kill_rate;
    p_inhibit = inhibit;
    p_dep_alloc = dep_alloc;
    p_dep_resolve = 20;
    p_dep_fail = dep_fail;
    p_arm = 10;
    p_reconfigure = 20;
  endtask

  task automatic new_pool();
    for (int i = 0; i < PoolSize; i++) pool[i] = $urandom_range(NumUnderlyings - 1);
  endtask

  task automatic do_reset(input int length);
    drive_rst_n = 1'b0;
    run_cycles(length);
    drive_rst_n = 1'b1;
  endtask

  // An uncorrectable queue word keeps the head and queues every other
  // underlying again in index order from the damaged word onward.
  task automatic requeue_from(input int position);
    int rest[$];
    while (fifo.size() > position) rest.push_front(fifo.pop_back());
    rest.sort();
    foreach (rest[i]) fifo.push_back(rest[i]);
  endtask

  function automatic int fifo_position(input int und);
    foreach (fifo[i]) if (fifo[i] == und) return i;
    return -1;
  endfunction

  // queue the round's underlyings with the engine armed and the host inhibit
  // holding the starts
  task automatic queue_round(input int unds[EccRound]);
    p_arm = 0;
    p_kill = 0;
    p_order = 100;
    p_ready = 100;
    p_inhibit = 0;
    p_dep_alloc = 0;
    p_dep_fail = 0;
    p_decision = 0;
    p_reconfigure = 0;
    reconfigure();
    traffic = 1'b0;
    drive_gap = 1'b0;
    drive_host = 1'b1;
    run_cycles(40);

    control_cycle(1'b1, 1'b0);
    run_cycles(2);

    for (int i = 0; i < EccRound; i++) begin
      starts_seen[unds[i]] = 0;
      evals_seen[unds[i]]  = 0;
    end
    for (int i = 0; i < EccRound; i++) begin
      @(negedge clk);
      check_outputs();
      drive_inputs();
      drive_dec_valid = 1'b1;
      drive_decision = random_decision(OP_FILL, unds[i]);
      drive_decision.order = 1'b1;
      drive_decision.start_count = StartCountWidth'(m_count);
      dec.valid = 1'b1;
      dec.decision = drive_decision;
      model_step();
      cycle++;
    end
    run_cycles(4);
  endtask

  // arm and run until the model's queue is empty
  task automatic drain_round();
    ecc_slack = 1 << 20;
    traffic = 1'b1;
    drive_host = 1'b0;
    p_order = 0;
    p_arm = 100;
    for (int i = 0; i < 60 && fifo.size() != 0; i++) run_cycles(100);
    run_cycles(100);
    check(fifo.size() == 0, $sformatf("%0d orders left after the error round", fifo.size()));
  endtask

  // every queued underlying starts exactly once, a dropped one never (or is evaluated once)
  task automatic check_round(input int unds[EccRound], input int dropped);
    for (int i = 0; i < EccRound; i++) begin
      if (unds[i] == dropped) begin
        check(starts_seen[unds[i]] == 0 && evals_seen[unds[i]] == (Coalesce ? 0 : 1), $sformatf(
              "dropped underlying %0d: %0d starts, %0d evaluations",
              unds[i],
              starts_seen[unds[i]],
              evals_seen[unds[i]]
              ));
      end else begin
        check(starts_seen[unds[i]] == 1 && evals_seen[unds[i]] == 0, $sformatf(
              "underlying %0d: %0d starts, %0d evaluations",
              unds[i],
              starts_seen[unds[i]],
              evals_seen[unds[i]]
              ));
      end
    end
  endtask

  task automatic check_counts(input int corr, input int uncorr, input int rebuilds,
                              input int corr_before, input int uncorr_before,
                              input int rebuild_before, input string what);
    check(corr_seen - corr_before == corr, $sformatf(
          "%s: %0d corrected errors counted, expected %0d", what, corr_seen - corr_before, corr));
    check(uncorr_seen - uncorr_before == uncorr, $sformatf(
          "%s: %0d uncorrectable errors counted, expected %0d",
          what,
          uncorr_seen - uncorr_before,
          uncorr
          ));
    check(rebuild_seen - rebuild_before == rebuilds, $sformatf(
          "%s: %0d rebuild events, expected %0d", what, rebuild_seen - rebuild_before, rebuilds));
  endtask

  // Queue a new underlying while the sweep runs, at the sweep point when und
  // is negative. A push below the sweep holds it for one cycle, and every
  // re-queued underlying at or above the sweep is still to come.
  task automatic queue_in_rebuild(input int und_in, output int und);
    int sweep;
    int place;
    @(negedge clk);
    check_outputs();
    drive_inputs();
    sweep = cycle - rebuild_at - rebuild_pauses;
    und = und_in < 0 ? sweep : und_in;
    starts_seen[und] = 0;
    evals_seen[und] = 0;
    drive_dec_valid = 1'b1;
    drive_decision = random_decision(OP_FILL, und);
    drive_decision.order = 1'b1;
    drive_decision.start_count = StartCountWidth'(m_count);
    dec.valid = 1'b1;
    dec.decision = drive_decision;
    model_step();
    cycle++;
    if (und < sweep) rebuild_pauses++;
    check(fifo.size() != 0 && fifo[fifo.size()-1] == und, $sformatf(
          "underlying %0d not queued during the rebuild", und));
    void'(fifo.pop_back());
    place = fifo.size();
    for (int i = fifo.size() - 1; i >= 1; i--) if (fifo[i] >= max2(und, sweep)) place = i;
    fifo.insert(place, und);
  endtask

  // Damage queued words while the host inhibit holds the starts, then let
  // them go. The head and the read stage hold the first two underlyings, so
  // only words from position 2 on are still in the RAM.
  task automatic ecc_test();
    int unds[EccRound];
    int added[3];
    int hits;
    int corr_before;
    int uncorr_before;
    int rebuild_before;
    int position;

    // single flips at both ends of the word, a double flip at the low end,
    // and single and double flips in unstarted orders
    unds = '{90, 12, 77, 33, 120, 5, 64, 101, 20, 50, 3, 115};
    queue_round(unds);
    corr_before = corr_seen;
    uncorr_before = uncorr_seen;
    rebuild_before = rebuild_seen;
    flip_order_bits(unds[2], 5, -1);
    flip_order_bits(unds[5], 5, 40);
    q_valid[unds[5]] = 1'b0;
    flip_fifo_bits(unds[3], 0, -1, hits);
    check(hits != 0, "no FIFO word found for the low single-bit flip");
    flip_fifo_bits(unds[4], FifoTop, -1, hits);
    check(hits != 0, "no FIFO word found for the high single-bit flip");
    flip_fifo_bits(unds[7], 0, 1, hits);
    check(hits != 0, "no FIFO word found for the low double-bit flip");
    requeue_from(7);
    drain_round();
    check_round(unds, unds[5]);
    check_counts(3, 2, 1, corr_before, uncorr_before, rebuild_before, "first round");

    // a double flip at the high end, one behind it that the flush discards,
    // and a third in a word that the sweep queued
    unds = '{700, 31, 999, 64, 7, 512, 300, 45, 1023, 0, 260, 88};
    queue_round(unds);
    corr_before = corr_seen;
    uncorr_before = uncorr_seen;
    rebuild_before = rebuild_seen;
    flip_fifo_bits(unds[4], FifoTop - 1, FifoTop, hits);
    check(hits != 0, "no FIFO word found for the high double-bit flip");
    flip_fifo_bits(unds[9], 3, 9, hits);
    check(hits != 0, "no FIFO word found for the discarded double-bit flip");
    requeue_from(4);
    ecc_slack = 1 << 20;
    traffic = 1'b1;
    drive_host = 1'b0;
    p_order = 0;
    p_arm = 100;
    for (int i = 0; i < 2000 && rebuild_seen == rebuild_before; i++) run_cycles(1);
    check(rebuild_seen == rebuild_before + 1, "no rebuild after the high double-bit flip");

    // hold the starts while the sweep passes underlying 260, queue new ones
    // below, at and above the sweep, then damage the new word of 260
    drive_host = 1'b1;
    run_cycles(150);
    queue_in_rebuild(10, added[0]);
    queue_in_rebuild(-1, added[1]);
    queue_in_rebuild(900, added[2]);
    run_cycles(447);
    position = fifo_position(260);
    check(position >= 3, $sformatf("underlying 260 at queue position %0d", position));
    if (position >= 3) begin
      flip_fifo_bits(260, 0, FifoTop, hits);
      check(hits != 0, "no FIFO word found for the flip during the rebuild");
      requeue_from(position);
    end
    drive_host = 1'b0;
    drain_round();
    check_round(unds, -1);
    foreach (added[i])
      check(starts_seen[added[i]] == 1 && evals_seen[added[i]] == 0, $sformatf(
            "underlying %0d queued during the rebuild: %0d starts, %0d evaluations",
            added[i],
            starts_seen[added[i]],
            evals_seen[added[i]]
            ));
    check_counts(0, 2, 2, corr_before, uncorr_before, rebuild_before, "second round");

    control_cycle(1'b0, 1'b1);
    ecc_slack = 0;
  endtask

  initial begin
    int scale;
    int boot_before;
    rst_n = 1'b0;
    kill = 1'b0;
    arm = 1'b0;
    m_tready = 1'b0;
    gap_inhibit = 1'b0;
    host_inhibit = 1'b0;
    clordid_write = 1'b0;
    dec.valid = 1'b0;
    dec.inflight_busy = 1'b0;
    dep.pending = '0;
    dep.failed = '0;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    cycle = 0;
    drive_rst_n = 1'b0;
    drive_gap = 1'b0;
    drive_host = 1'b0;
    drive_decision = '0;
    clordid_value = '0;
    fixed_length = 0;
    wide_pool = 1'b0;
    traffic = 1'b0;
    ecc_slack = 0;
    for (int i = 0; i < UndoEntries; i++) dep.und[i] = '0;
    new_pool();
    set_knobs(30, 70, 50, 2, 5, 10, 20);
    new_template();
    reset_model();

    // reset, then the boot abort beat held under backpressure
    p_ready = 0;
    do_reset(5);
    run_cycles(6);
    p_ready = 50;
    run_cycles(10);
    check(cov_boot == 1, "boot abort beat not accepted");

    // every length, one configuration each
    traffic = 1'b1;
    set_knobs(20, 80, 50, 0, 2, 8, 10);
    p_reconfigure = 0;
    for (int length = 9; length <= TplBytes; length++) begin
      fixed_length = length;
      reconfigure();
      p_arm = 100;
      for (int i = 0; i < 20 && !cov_length[length]; i++) run_cycles(25);
    end
    fixed_length = 0;

    // random traffic in several settings
    for (int round = 0; round < 6 * scale; round++) begin
      new_pool();
      wide_pool = round % 3 == 2;
      case (round % 6)
        0: set_knobs(30, 70, 50, 2, 5, 10, 20);
        1: set_knobs(60, 60, 50, 1, 10, 25, 30);
        2: set_knobs(45, 50, 90, 3, 2, 15, 10);
        3: set_knobs(70, 85, 30, 1, 20, 5, 40);
        4: set_knobs(40, 40, 50, 6, 5, 20, 20);
        default: set_knobs(55, 75, 60, 2, 8, 12, 25);
      endcase
      run_cycles(6000);
      if (round % 2 == 1) begin
        // reset in mid-traffic
        boot_before = cov_boot;
        do_reset($urandom_range(4, 1));
        run_cycles(40);
        check(cov_boot == boot_before + 1, "no abort beat after a reset in mid-traffic");
      end
    end

    ecc_test();

    traffic = 1'b0;
    p_ready = 100;
    run_cycles(50);

    // cases the run must have reached
    check(
        Coalesce ? cov_replace != 0 && cov_withdraw != 0 : cov_held != 0 && cov_void != 0 &&
              cov_eval != 0 && cov_disarmed != 0,
        "queue cases not reached");
    check(cov_stale != 0, "no stale decision discarded");
    check(cov_wait_discard != 0, "no decision discarded while waiting for an abort");
    check(cov_bypass_exact != 0 && cov_head_exact != 0, "exact start timing not reached");
    check(cov_commit != 0 && cov_abort_dep != 0 && cov_abort_kill != 0,
          "commit or abort not reached");
    check(cov_kill_last != 0, "kill with the last beat presented not reached");
    check(cov_dep_hold != 0, "last beat never held");
    check(cov_boot >= 2, "boot beat after a mid-traffic reset not reached");
    for (int f = 1; f < 4; f++)
    for (int e = 0; e < 2; e++)
    check(cov_straddle[f][e] != 0, $sformatf("field %0d byte order %0d never straddled", f, e));
    for (int length = 9; length <= TplBytes; length++)
    check(cov_length[length], $sformatf("no message of length %0d committed", length));

    $display(
        "coverage: replace %0d withdraw %0d held %0d void %0d eval %0d disarmed %0d stale %0d wait %0d",
        cov_replace, cov_withdraw, cov_held, cov_void, cov_eval, cov_disarmed, cov_stale,
        cov_wait_discard);
    $display(
        "coverage: bypass %0d head %0d commit %0d abort dep %0d kill %0d kill-last %0d hold %0d",
        cov_bypass_exact, cov_head_exact, cov_commit, cov_abort_dep, cov_abort_kill, cov_kill_last,
        cov_dep_hold);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "orders test failed");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
