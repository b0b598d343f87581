typedef struct {
  int     und;
  longint hedge_units;
} btw_tb_commit_t;

typedef struct {
  longint beat_cycle;
  int     und;
  bit     order;
} btw_tb_fill_t;

// a record after which the model's gap inhibit dropped
typedef struct {
  longint beat_cycle;
  longint merge_cycle;
} btw_tb_close_t;

class btw_tb_env;
  virtual btw_tb_ctl_if ctl;
  virtual btw_tb_mem_if mem;
  btw_tb_rng            rng;
  btw_tb_merge          merge;
  btw_tb_mac            mac               [2];
  btw_tb_tcp            tcp;
  btw_tb_host           host;

  bit                   line_b;
  bit                   coalesce;
  int                   generation;
  bit                   init_busy              = 1'b1;
  bit                   reset_edge_check;

  int                   passed;
  int                   failed;
  int                   reported;

  // message checking
  bit                   exact;
  int                   expect_und             = -1;
  int                   commits;
  int                   aborts;
  btw_tb_commit_t       committed         [$];
  int                   latency_max;
  int                   latency_count;
  btw_tb_fill_t         fills             [$];
  bit                   used[int];
  byte unsigned         expected          [$];
  longint               last_first_cycle;
  int                   messages_started;
  longint               last_record_beat  [2];
  longint               inhibit_seen           = -1;
  int                   messages_for[int];
  btw_tb_close_t        gap_closes        [$];

  function new(virtual btw_tb_ctl_if ctl, virtual btw_tb_axis_if rxa, virtual btw_tb_axis_if rxb,
               virtual btw_tb_axis_if tx, virtual btw_tb_axil_if axil, longint unsigned seed,
               bit line_b, bit coalesce);
    btw_tb_rng tcp_rng;
    btw_tb_rng host_rng;
    this.ctl = ctl;
    this.line_b = line_b;
    this.coalesce = coalesce;
    rng = new(seed);
    tcp_rng = new(seed + 1);
    host_rng = new(seed + 2);
    merge = new(ctl, this);
    mac[0] = new(0, rxa, ctl, this, merge);
    mac[1] = new(1, rxb, ctl, this, merge);
    tcp = new(tx, ctl, this, tcp_rng);
    host = new(axil, ctl, this, host_rng);
    btw_model_reset(int'(line_b), int'(coalesce));
  endfunction

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
      return;
    end
    failed++;
    if (reported++ < 50) $display("ERROR cycle %0d: %s", ctl.cycle, what);
  endfunction

  task start();
    host.drive_idle();
    fork
      merge.run();
      mac[0].run();
      mac[1].run();
    join_none
    tcp.run();
  endtask

  // reset

  task reset_dut(int cycles, int access = BTW_TB_ACCESS_NONE);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    generation++;
    init_busy = 1'b1;
    btw_model_reset(int'(line_b), int'(coalesce));
    tcp.on_reset();
    merge.pending.delete();
    fills.delete();
    used.delete();
    repeat (cycles) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    tcp.last_end = ctl.cycle;
    if (access != BTW_TB_ACCESS_NONE) first_cycle_access(access);
  endtask

  // a read, a write or both presented in the first cycle after reset
  task first_cycle_access(int access);
    int unsigned data;
    int read_resp;
    int write_resp;
    bit reading = access == BTW_TB_ACCESS_BOTH || access == BTW_TB_ACCESS_READ;
    bit writing = access == BTW_TB_ACCESS_BOTH || access == BTW_TB_ACCESS_WRITE;
    fork
      if (reading) host.read_now(BTW_ID, data, read_resp);
      if (writing) host.write_now(BTW_CLORDID, 32'h0000_1234, write_resp);
    join
    if (reading)
      check(read_resp == 0 && data == BTW_ID_VALUE, $sformatf(
            "ID read in the first cycle after reset: 0x%08x resp %0d", data, read_resp));
    if (writing) begin
      check(write_resp == btw_model_reg_write(BTW_CLORDID, 32'h0000_1234),
            "CLORDID write in the first cycle after reset");
      reg_check(BTW_CLORDID);
    end
  endtask

  task wait_init();
    int unsigned status;
    int resp;
    for (int i = 0; i < 2000; i++) begin
      host.read(BTW_STATUS, status, resp);
      if (!status[0]) begin
        init_busy = 1'b0;
        return;
      end
      repeat (20) @(posedge ctl.clk);
    end
    check(0, "STATUS.init_busy still set after 40000 cycles");
  endtask

  // host port, mirrored into the model

  task reg_write(int unsigned addr, int unsigned data);
    int resp;
    int expected;
    host.write(addr, data, resp);
    expected = btw_model_reg_write(int'(addr), int'(data));
    check(resp == expected, $sformatf(
          "write 0x%03x = 0x%08x: bresp %0d, expected %0d", addr, data, resp, expected));
  endtask

  task reg_read(int unsigned addr, output int unsigned data);
    int resp;
    host.read(addr, data, resp);
  endtask

  task reg_check(int unsigned addr);
    int unsigned data;
    int resp;
    int expected;
    int expected_resp;
    host.read(addr, data, resp);
    expected_resp = btw_model_reg_read(int'(addr), expected);
    check(resp == expected_resp, $sformatf(
          "read 0x%03x: rresp %0d, expected %0d", addr, resp, expected_resp));
    if (btw_model_reg_known(int'(addr)))
      check(data == btw_tb_uint_t'(expected), $sformatf(
            "read 0x%03x: 0x%08x, expected 0x%08x", addr, data, expected));
  endtask

  task command(int op, int unsigned args[8], int count, output int result);
    int unsigned done;
    int unsigned target;
    int expected;
    int resp;
    for (int i = 0; i < count; i++) reg_write(BTW_CMD_ARG0 + 4 * i, args[i]);
    if (op == BTW_OP_KILL) kill_doorbell();
    else reg_write(BTW_CMD_OP, op);
    void'(btw_model_reg_read(BTW_CMD_DONE, expected));
    target = btw_tb_uint_t'(expected);
    for (int i = 0; i < 5000; i++) begin
      host.read(BTW_CMD_DONE, done, resp);
      if (done == target) break;
    end
    check(done == target, $sformatf(
          "command 0x%02x completes: CMD_DONE %0d, expected %0d", op, done, target));
    void'(btw_model_reg_read(BTW_CMD_RESULT, result));
    reg_check(BTW_CMD_RESULT);
    case (op)
      BTW_OP_OPT_READ: for (int i = 0; i < 3; i++) reg_check(BTW_RESULT0 + 4 * i);
      BTW_OP_LOT_READ: for (int i = 1; i < 8; i++) reg_check(BTW_RESULT0 + 4 * i);
      BTW_OP_POS_READ: for (int i = 0; i < 5; i++) reg_check(BTW_RESULT0 + 4 * i);
      default: ;
    endcase
  endtask

  // A kill takes effect when its doorbell write is accepted, a cycle or more ahead of the
  // write response, so the model is told at the falling edge after that handshake.
  task kill_doorbell();
    int resp;
    int expected;
    fork
      host.write(BTW_CMD_OP, BTW_OP_KILL, resp);
      begin
        bit address_done = 1'b0;
        bit data_done = 1'b0;
        while (!(address_done && data_done)) begin
          @(posedge ctl.clk);
          if (host.vif.awvalid === 1'b1 && host.vif.awready === 1'b1) address_done = 1'b1;
          if (host.vif.wvalid === 1'b1 && host.vif.wready === 1'b1) data_done = 1'b1;
        end
        @(negedge ctl.clk);
        expected = btw_model_reg_write(BTW_CMD_OP, BTW_OP_KILL);
      end
    join
    check(resp == expected, $sformatf("kill doorbell: bresp %0d, expected %0d", resp, expected));
  endtask

  task opt_write(int opt, int und, int hedge_units, bit valid = 1'b1);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0]   = opt;
    args[1]   = (valid << 31) | und;
    args[2]   = hedge_units;
    used[und] = 1'b1;
    command(BTW_OP_OPT_WRITE, args, 3, result);
  endtask

  // recip is floor(2^32 / lot) unless given
  task lot_write(int und, int lot, int mode, int unsigned band, int order_cap, int unsigned pos_cap,
                 output int result, input longint recip = -1);
    int unsigned args[8] = '{default: 0};
    longint unsigned r = recip >= 0 ? btw_tb_ulong_t'(recip) : (lot == 0 ? 0 : (64'd1 << 32) / lot);
    args[0]   = und;
    args[1]   = (mode << 16) | (lot & 16'hFFFF);
    args[2]   = r[31:0];
    args[3]   = r[32];
    args[4]   = band;
    args[5]   = order_cap;
    args[6]   = pos_cap;
    args[7]   = instrument_of(und);
    used[und] = 1'b1;
    command(BTW_OP_LOT_WRITE, args, 8, result);
  endtask

  function int unsigned instrument_of(int und);
    return 32'h4900_0000 | (und << 4) | 4'hB;
  endfunction

  task session_enable(int slot, longint unsigned first);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0] = slot;
    args[1] = first[31:0];
    args[2] = first[63:32];
    command(BTW_OP_SESSION_ENABLE, args, 3, result);
  endtask

  task arm();
    int unsigned args[8] = '{default: 0};
    int result;
    command(BTW_OP_ARM, args, 0, result);
    check(result == 0, "ARM accepted");
  endtask

  task pos_read(int und);
    int unsigned args[8] = '{default: 0};
    int result;
    args[0] = und;
    command(BTW_OP_POS_READ, args, 1, result);
  endtask

  // line a, and line b when present, on session slot 0
  task configure_lines(int unsigned session = 32'h5E55_0001, int slot = 0);
    reg_write(BTW_LINE_IP0 + 8 * slot, BTW_TB_IP_A);
    reg_write(BTW_LINE_PORT0 + 8 * slot, BTW_TB_PORT);
    reg_write(BTW_LINE_IP0 + 32'h40 + 8 * slot, BTW_TB_IP_B);
    reg_write(BTW_LINE_PORT0 + 32'h40 + 8 * slot, BTW_TB_PORT);
    reg_write(BTW_SESSION_ID0 + 4 * slot, session);
  endtask

  // template of the given length with side and instrument in the first beat
  task configure_template(int length, bit random_layout);
    int unsigned word;
    int side_offset = 0;
    int instrument_offset = 1;
    int qty_offset = 8;
    int clordid_offset = 12;
    bit [3:0] little = 4'b0100;

    if (random_layout) begin
      instrument_offset = rng.range(0, 4);
      side_offset = instrument_offset == 0 ? rng.range(4, 7) : rng.range(0, instrument_offset - 1);
      qty_offset = rng.range(8, length - 8);
      clordid_offset = rng.chance(50) ? rng.range(qty_offset + 4, length - 4) : -1;
      if (clordid_offset < 0) begin
        clordid_offset = qty_offset;
        qty_offset = rng.range(clordid_offset + 4, length - 4);
      end
      little = 4'(rng.below(16));
    end
    for (int j = 0; j < length; j += 4) begin
      word = random_layout ? btw_tb_uint_t'(rng.next64()) : 32'hC0DE_0000 | j;
      reg_write(BTW_TEMPLATE0 + j, word);
    end
    reg_write(BTW_TPL_LENGTH, length);
    reg_write(BTW_SIDE_CODES, {8'h53, 8'h42});
    reg_write(BTW_FIELD_SIDE, 32'h8000_0000 | (little[0] << 8) | side_offset);
    reg_write(BTW_FIELD_QTY, 32'h8000_0000 | (little[1] << 8) | qty_offset);
    reg_write(BTW_FIELD_CLORDID, 32'h8000_0000 | (little[2] << 8) | clordid_offset);
    reg_write(BTW_FIELD_INSTRUMENT, 32'h8000_0000 | (little[3] << 8) | instrument_offset);
    reg_write(BTW_CLORDID, 32'hFFFF_FFFE);
    for (int unsigned addr = BTW_CLORDID; addr <= BTW_FIELD_INSTRUMENT; addr += 4) reg_check(addr);
  endtask

  // receive side

  function void send(int line, btw_tb_frame f);
    mac[line].push(f);
  endfunction

  function void merge_token(btw_tb_token_t token);
    int info;
    bit record;
    bit gap_before;
    if (token.generation != generation) return;
    record = token.token < btw_model_rx_tokens(token.handle) - 1;
    if (record) last_record_beat[token.line] = token.beat_cycle;
    btw_model_tick(token.cycle);
    gap_before = btw_model_gap_inhibit() != 0;
    info = btw_model_merge(token.handle, token.token, token.cycle);
    if (record && gap_before && btw_model_gap_inhibit() == 0)
      gap_closes.push_back('{beat_cycle: token.beat_cycle, merge_cycle: token.cycle});
    if (gap_closes.size() > 256) void'(gap_closes.pop_front());
    if (info >= 0) begin
      btw_tb_fill_t f;
      f.beat_cycle = token.beat_cycle;
      f.und = info & 16'hFFFF;
      f.order = info[16];
      fills.push_back(f);
      if (fills.size() > 4096) void'(fills.pop_front());
    end
  endfunction

  // egress

  function void msg_first(btw_tb_msg msg);
    msg.inhibit_seen = inhibit_seen;
    btw_model_msg_start();
    last_first_cycle = msg.first_cycle;
    messages_started++;
  endfunction

  function longint unsigned field_value(btw_tb_msg msg, int unsigned cfg, int bytes,
                                        output bit known);
    int offset = cfg & BTW_FIELD_OFFSET_MASK;
    longint unsigned value = 0;
    known = 1'b1;
    for (int i = 0; i < bytes; i++) begin
      int pos = offset + i;
      if (pos >= msg.data.size()) begin
        known = 1'b0;
        return 0;
      end
      if (cfg & BTW_FIELD_LITTLE) value |= btw_tb_ulong_t'(msg.data[pos]) << (8 * i);
      else value |= btw_tb_ulong_t'(msg.data[pos]) << (8 * (bytes - 1 - i));
    end
    return value;
  endfunction

  function int unsigned reg_value(int unsigned addr);
    int value;
    void'(btw_model_reg_read(int'(addr), value));
    return btw_tb_uint_t'(value);
  endfunction

  function void overlay(int unsigned cfg, int width, longint unsigned value, int length);
    int offset = cfg & BTW_FIELD_OFFSET_MASK;
    if (!cfg[31]) return;
    for (int i = 0; i < width; i++) begin
      int pos = offset + i;
      int shift = (cfg & BTW_FIELD_LITTLE) ? 8 * i : 8 * (width - 1 - i);
      if (pos < length) expected[pos] = byte'(value >> shift);
    end
  endfunction

  // the message as the template and the four fields make it
  function void expected_message(bit sell, longint unsigned qty, int unsigned clordid,
                                 int unsigned instrument);
    int length = reg_value(BTW_TPL_LENGTH);
    int unsigned codes = reg_value(BTW_SIDE_CODES);
    expected.delete();
    for (int i = 0; i < length; i++)
    expected.push_back(byte'(reg_value(BTW_TEMPLATE0 + (i & ~3)) >> (8 * (i % 4))));
    overlay(reg_value(BTW_FIELD_SIDE), 1, sell ? codes[15:8] : codes[7:0], length);
    overlay(reg_value(BTW_FIELD_QTY), 4, qty, length);
    overlay(reg_value(BTW_FIELD_CLORDID), 4, clordid, length);
    overlay(reg_value(BTW_FIELD_INSTRUMENT), 4, instrument, length);
  endfunction

  // an order aborted before its first beat was presented
  function void msg_abort_empty();
    btw_model_msg_abort(-1, 0, 0);
    aborts++;
  endfunction

  function void msg_end(btw_tb_msg msg);
    int und = -1;
    bit known;
    bit qty_known = 1'b0;
    bit sell = 1'b0;
    int lots;
    longint qty = 0;
    int sell_int;
    int unsigned instrument;
    int unsigned clordid = btw_tb_uint_t'(btw_model_clordid());
    int length = reg_value(BTW_TPL_LENGTH);
    int unsigned codes = reg_value(BTW_SIDE_CODES);
    string kind = msg.aborted ? "aborted" : "committed";

    instrument = btw_tb_uint_t'(field_value(msg, reg_value(BTW_FIELD_INSTRUMENT), 4, known));
    if (known && reg_value(BTW_FIELD_INSTRUMENT) >> 31)
      und = btw_model_und_of_instrument(int'(instrument));
    if (und < 0) und = expect_und;
    if (und < 0) begin
      check(0, $sformatf(
            "%s message of %0d bytes names no configured instrument", kind, msg.data.size()));
      return;
    end
    instrument = btw_tb_uint_t'(btw_model_lot_field(und, BTW_LOT_F_INSTRUMENT));

    if (exact) begin
      check(btw_model_msg_decide(und, sell_int, lots, qty) != 0, $sformatf(
            "%s message for underlying %0d where the model decides no order", kind, und));
      sell = sell_int != 0;
      qty_known = 1'b1;
    end else begin
      int unsigned side_byte = btw_tb_uint_t'(field_value(
          msg, reg_value(BTW_FIELD_SIDE), 1, known
      ));
      longint lot = btw_model_lot_field(und, BTW_LOT_F_LOT);
      longint n = btw_model_pos_field(und, BTW_POS_F_N);
      check(known && (side_byte == codes[7:0] || side_byte == codes[15:8]), $sformatf(
            "%s message side byte 0x%02x is a side code", kind, side_byte));
      sell = side_byte == codes[15:8];
      qty  = longint'(field_value(msg, reg_value(BTW_FIELD_QTY), 4, qty_known));
      if (qty_known) begin
        check(lot > 0 && qty > 0 && qty % lot == 0, $sformatf(
              "message quantity %0d is a whole number of lots of %0d", qty, lot));
        if (lot > 0)
          check(qty / lot <= btw_model_lot_field(und, BTW_LOT_F_ORDER_CAP), $sformatf(
                "message of %0d lots within the order cap", qty / lot));
        check((sell ? n : -n) + qty <= btw_model_lot_field(und, BTW_LOT_F_POS_CAP), $sformatf(
              "message of %0d units within the position cap with net hedge %0d", qty, n));
        check(btw_model_pos_field(und, BTW_POS_F_FROZEN) == 0, "message for a frozen underlying");
      end
    end

    expected_message(sell, btw_tb_ulong_t'(qty), clordid, instrument);
    if (!msg.aborted)
      check(msg.data.size() == length, $sformatf(
            "message length %0d, template %0d", msg.data.size(), length));
    foreach (msg.data[i]) begin
      if (i >= expected.size()) break;
      if (!qty_known) begin
        int q = reg_value(BTW_FIELD_QTY) & BTW_FIELD_OFFSET_MASK;
        if (i >= q && i < q + 4) continue;
      end
      if (msg.data[i] != expected[i]) begin
        check(0, $sformatf(
              "%s message for underlying %0d byte %0d: 0x%02x, expected 0x%02x (side %0d qty %0d id %0d)",
              kind,
              und,
              i,
              msg.data[i],
              expected[i],
              sell,
              qty,
              clordid
              ));
        break;
      end
    end
    foreach (msg.keep[b]) begin
      bit [7:0] want = 8'hFF;
      if (!msg.aborted && b == msg.keep.size() - 1 && length % 8 != 0)
        want = 8'hFF >> (8 - length % 8);
      check(msg.keep[b] == want, $sformatf(
            "%s message beat %0d tkeep 0x%02x, expected 0x%02x", kind, b, msg.keep[b], want));
    end

    // a message commits only when no fill that it depended on failed
    if (msg.aborted)
      check(btw_model_msg_abort_cause(und, msg.first_cycle) != 0, $sformatf(
            "message for underlying %0d (first beat in cycle %0d) aborted without a failed fill or a kill",
            und,
            msg.first_cycle
            ));
    else
      check(btw_model_msg_bad_commit(und, msg.first_cycle) == 0, $sformatf(
            "message for underlying %0d (first beat in cycle %0d) committed on a fill that failed",
            und,
            msg.first_cycle
            ));
    if (!msg.aborted && !exact && qty_known)
      check(btw_model_msg_recent(und, msg.first_cycle, int'(sell), qty) != 0, $sformatf(
            "message for underlying %0d (first beat in cycle %0d, sell %0d, %0d units) is no decision on a recent position",
            und,
            msg.first_cycle,
            sell,
            qty
            ));
    if (messages_for.exists(und)) messages_for[und]++;
    else messages_for[und] = 1;

    // latency from the first fill after which the idle egress had an order to send
    foreach (fills[i]) begin
      if (fills[i].und != und || !fills[i].order) continue;
      if (fills[i].beat_cycle <= msg.idle_since || fills[i].beat_cycle >= msg.first_cycle) continue;
      if (fills[i].beat_cycle <= msg.inhibit_seen) continue;
      begin
        int latency = int'(msg.first_cycle - fills[i].beat_cycle);
        latency_count++;
        if (latency > latency_max) latency_max = latency;
        check(latency <= 20, $sformatf("hedge latency %0d cycles for underlying %0d", latency, und
              ));
      end
      break;
    end
    while (fills.size() > 0 && fills[0].beat_cycle <= msg.first_cycle) void'(fills.pop_front());

    if (msg.aborted) begin
      btw_model_msg_abort(und, sell ? qty : -qty, int'(qty_known));
      aborts++;
    end else begin
      btw_model_msg_commit(und, sell ? qty : -qty);
      commits++;
      committed.push_back('{und: und, hedge_units: sell ? qty : -qty});
    end
  endfunction

  // quiescence and end-of-phase checks

  task wait_quiet(int idle_cycles = 300, int limit = 400000);
    int quiet = 0;
    for (int i = 0; i < limit; i++) begin
      @(posedge ctl.clk);
      if (mac[0].idle() && mac[1].idle() && merge.empty() && tcp.idle()) quiet++;
      else quiet = 0;
      if (quiet >= idle_cycles) return;
    end
    check(0, "no quiescence");
  endtask

  task drain_events();
    int unsigned count;
    int unsigned w[4];
    int resp;
    reg_read(BTW_EVQ_COUNT, count);
    check((ctl.irq === 1'b1) == (count != 0), $sformatf(
          "irq %b with %0d events queued", ctl.irq, count));
    reg_check(BTW_EVQ_COUNT);
    for (int n = 0; n < 200 && count != 0; n++) begin
      for (int i = 0; i < 4; i++) reg_read(BTW_EVQ_W0 + 4 * i, w[i]);
      check(btw_model_evt_match(int'(w[0]), int'(w[1]), int'(w[2]), int'(w[3])) != 0, $sformatf(
            "unexpected event %08x %08x %08x %08x", w[0], w[1], w[2], w[3]));
      reg_write(BTW_EVQ_POP, 1);
      reg_read(BTW_EVQ_COUNT, count);
    end
    check(count == 0, "event queue drained");
    check(ctl.irq !== 1'b1, "irq low with the event queue empty");
    for (int i = 0; i < btw_model_evt_pending() && i < 10; i++)
      $display(
          "  missing event %08x %08x %08x %08x",
          btw_model_evt_word(
              i, 0
          ),
          btw_model_evt_word(
              i, 1
          ),
          btw_model_evt_word(
              i, 2
          ),
          btw_model_evt_word(
              i, 3
          )
      );
    check(btw_model_evt_pending() == 0, $sformatf(
          "%0d expected events never raised", btw_model_evt_pending()));
    btw_model_evt_clear();
  endtask

  task check_state();
    int sell;
    int lots;
    longint qty;
    drain_events();
    for (int i = 0; i < 69; i++) begin
      if (i % 16 >= 12 && i < 32) continue;
      if (i == 39 || (i > 39 && i < 48) || (i > 57 && i < 64)) continue;
      reg_check(BTW_COUNTER0 + 4 * i);
    end
    reg_check(BTW_STATUS);
    reg_check(BTW_SESSION_STATE);
    reg_check(BTW_CMD_PENDING);
    reg_check(BTW_CLORDID);
    foreach (used[und]) begin
      pos_read(und);
      if (btw_model_armed() && !btw_model_inhibit())
        check(btw_model_decide_now(und, sell, lots, qty) == 0, $sformatf(
              "underlying %0d still has an order (%0d lots) at quiescence", und, lots));
    end
  endtask

  // every position as the host reads it, one POS_READ after the other; the next argument is
  // written while the results of the previous read are fetched
  task check_positions();
    int unsigned pending;
    int unsigned done;
    int unsigned target;
    int unsigned got[5];
    int unsigned want[5];
    int resp;
    int expected;
    bit same;
    int mismatches = 0;

    wait_quiet(20);
    for (int i = 0; i < 1000; i++) begin
      host.read(BTW_CMD_PENDING, pending, resp);
      if (pending == 0) break;
    end
    check(pending == 0, "position sweep: command queue empty");
    host.read(BTW_CMD_DONE, target, resp);
    host.write(BTW_CMD_ARG0, 0, resp);
    check(resp == btw_model_reg_write(BTW_CMD_ARG0, 0), "position sweep: CMD_ARG0 write");
    for (int und = 0; und < 1024; und++) begin
      host.write_now(BTW_CMD_OP, BTW_OP_POS_READ, resp);
      check(resp == btw_model_reg_write(BTW_CMD_OP, BTW_OP_POS_READ), $sformatf(
            "position sweep: POS_READ doorbell for underlying %0d", und));
      done = target;
      target++;
      for (int i = 0; i < 1000 && done != target; i++) host.read_now(BTW_CMD_DONE, done, resp);
      if (done != target) begin
        check(0, $sformatf("position sweep: POS_READ of underlying %0d did not complete", und));
        return;
      end
      for (int i = 0; i < 5; i++) begin
        void'(btw_model_reg_read(BTW_RESULT0 + 4 * i, expected));
        want[i] = btw_tb_uint_t'(expected);
      end
      fork
        for (int i = 0; i < 5; i++) host.read_now(BTW_RESULT0 + 4 * i, got[i], resp);
        if (und < 1023) begin
          int write_resp;
          host.write_now(BTW_CMD_ARG0, und + 1, write_resp);
          check(write_resp == btw_model_reg_write(BTW_CMD_ARG0, und + 1),
                "position sweep: CMD_ARG0 write");
        end
      join
      same = 1'b1;
      foreach (got[i]) if (got[i] != want[i]) same = 1'b0;
      if (!same) begin
        mismatches++;
        check(0, $sformatf(
              "position %0d: R 0x%08x%08x N 0x%08x%08x frozen %0d, model R 0x%08x%08x N 0x%08x%08x frozen %0d",
              und,
              got[1],
              got[0],
              got[3],
              got[2],
              got[4],
              want[1],
              want[0],
              want[3],
              want[2],
              want[4]
              ));
      end
    end
    check(mismatches == 0, $sformatf("%0d of 1024 positions differ from the model", mismatches));

    // errors that the sweep met in position and lot words
    for (int i = BTW_CNT_ECC_POS_CORR; i <= BTW_CNT_ECC_LOT_UNCORR; i++)
      reg_check(BTW_COUNTER0 + 4 * i);
  endtask

  function int messages_of(int und);
    return messages_for.exists(und) ? messages_for[und] : 0;
  endfunction

  function void report(string test);
    if (latency_count > 0)
      $display("latency max %0d cycles (%0d hedges measured)", latency_max, latency_count);
    $display("%s: %0d commits, %0d aborts", test, commits, aborts);
  endfunction
endclass
