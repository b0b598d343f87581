module btw_ctrl_tb
  import btw_pkg::*;
  import btw_ctrl_tb_pkg::*;
#(
    parameter bit LineBEnable = 1'b1,
    parameter bit Coalesce    = 1'b1
);

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam int EventSources = 5;

  logic clk;
  logic rst_n;

  always #1.28 clk = ~clk;

  // host port
  logic [HostAddrWidth-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [HostDataWidth-1:0] wdata;
  logic [HostDataWidth/8-1:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [HostAddrWidth-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [HostDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;

  // unit side
  btw_ses_if ses ();
  btw_opt_host_if opt ();
  btw_host_if host ();
  btw_evt_if evt_win ();
  btw_evt_if evt_pos ();
  btw_evt_if evt_lot ();
  btw_evt_if evt_tx ();
  btw_evt_if evt_queue ();

  btw_rx_line_cfg_t rx_cfg_a;
  btw_rx_line_cfg_t rx_cfg_b;
  logic [NumSessions-1:0][31:0] session_id;
  logic [GapTimerWidth-1:0] gap_timer;
  logic [15:0] scrub_interval;
  btw_tpl_cfg_t tpl;
  logic kill;
  logic arm;
  logic armed;
  logic clordid_write;
  logic [ClOrdIdWidth-1:0] clordid_value;
  logic [ClOrdIdWidth-1:0] clordid_next;
  logic gap_inhibit;
  logic host_inhibit;
  logic [NumSessions-1:0][1:0] session_state;
  logic init_busy;
  logic msg_in_flight;
  logic [RxCounters-1:0] rx_cnt_a;
  logic [RxCounters-1:0] rx_cnt_b;
  logic [WinCounters-1:0] win_cnt;
  logic [EccCounters-1:0] ecc_cnt;
  logic [PipeCounters-1:0] pipe_cnt;

  btw_ctrl #(
      .LineBEnable(LineBEnable),
      .Coalesce   (Coalesce)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .awaddr        (awaddr),
      .awvalid       (awvalid),
      .awready       (awready),
      .wdata         (wdata),
      .wstrb         (wstrb),
      .wvalid        (wvalid),
      .wready        (wready),
      .bresp         (bresp),
      .bvalid        (bvalid),
      .bready        (bready),
      .araddr        (araddr),
      .arvalid       (arvalid),
      .arready       (arready),
      .rdata         (rdata),
      .rresp         (rresp),
      .rvalid        (rvalid),
      .rready        (rready),
      .irq           (irq),
      .rx_cfg_a      (rx_cfg_a),
      .rx_cfg_b      (rx_cfg_b),
      .session_id    (session_id),
      .gap_timer     (gap_timer),
      .scrub_interval(scrub_interval),
      .tpl           (tpl),
      .ses           (ses),
      .opt           (opt),
      .host          (host),
      .evt_win       (evt_win),
      .evt_pos       (evt_pos),
      .evt_lot       (evt_lot),
      .evt_tx        (evt_tx),
      .evt_queue     (evt_queue),
      .kill          (kill),
      .arm           (arm),
      .armed         (armed),
      .clordid_write (clordid_write),
      .clordid_value (clordid_value),
      .clordid_next  (clordid_next),
      .gap_inhibit   (gap_inhibit),
      .host_inhibit  (host_inhibit),
      .session_state (session_state),
      .init_busy     (init_busy),
      .msg_in_flight (msg_in_flight),
      .rx_cnt_a      (rx_cnt_a),
      .rx_cnt_b      (rx_cnt_b),
      .win_cnt       (win_cnt),
      .ecc_cnt       (ecc_cnt),
      .pipe_cnt      (pipe_cnt)
  );

  btw_ctrl_host_bfm u_bfm (
      .clk    (clk),
      .awaddr (awaddr),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wvalid (wvalid),
      .wready (wready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arvalid(arvalid),
      .arready(arready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rvalid (rvalid),
      .rready (rready)
  );

  btw_ctrl_unit_stub u_stub (
      .clk  (clk),
      .rst_n(rst_n),
      .ses  (ses),
      .opt  (opt),
      .host (host)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // the order unit as far as the controller sees it
  int arm_pulses;
  int kill_pulses;
  logic [31:0] clordid_log[$];
  longint cycle;
  longint w_handshake_cycle;
  longint ar_handshake_cycle;

  // tests can also hold the engine armed
  logic armed_state;
  logic armed_force;

  assign armed = armed_state || armed_force;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_state  <= 1'b0;
      clordid_next <= '0;
    end else begin
      if (kill) armed_state <= 1'b0;
      else if (arm) armed_state <= 1'b1;
      if (clordid_write) clordid_next <= clordid_value;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (arm) arm_pulses++;
      if (kill) kill_pulses++;
      if (clordid_write) clordid_log.push_back(clordid_value);
      if (wvalid && wready) w_handshake_cycle = cycle;
      if (arvalid && arready) ar_handshake_cycle = cycle;
    end
  end

  // expected state
  btw_ctrl_reg_model model;
  int exp_done;
  int exp_pending;
  bit [31:0] exp_result;
  bit [31:0] exp_results[8];
  bit exp_overflow;
  bit exp_index_lost;
  bit [31:0] exp_counter[128];
  btw_event_t evq_model[$];

  function automatic void reset_expected();
    model.reset();
    exp_done = 0;
    exp_pending = 0;
    exp_result = 0;
    foreach (exp_results[i]) exp_results[i] = 0;
    exp_overflow   = 0;
    exp_index_lost = 0;
    foreach (exp_counter[i]) exp_counter[i] = 0;
    evq_model.delete();
  endfunction

  function automatic bit locked_now();
    return armed || msg_in_flight;
  endfunction

  function automatic bit [31:0] expected_status();
    bit [31:0] status = '0;
    status[StatusInitBusy] = init_busy;
    status[StatusArmed] = armed;
    status[StatusInhibit] = gap_inhibit || exp_overflow || exp_index_lost;
    status[StatusGapInhibit] = gap_inhibit;
    status[StatusEvqOverflow] = exp_overflow;
    status[StatusOptIndexLost] = exp_index_lost;
    status[StatusMsgInFlight] = msg_in_flight;
    status[StatusCmdqFull] = exp_pending == CmdQueueDepth;
    return status;
  endfunction

  function automatic bit [31:0] event_word(btw_event_t event_data, int index);
    unique case (index)
      0: return event_data.w0;
      1: return event_data.w1;
      2: return event_data.w2;
      default: return event_data.w3;
    endcase
  endfunction

  function automatic bit [31:0] expected_value(int addr);
    if (!model.mapped(addr)) return 0;
    if (model.info[addr].access == ACCESS_WO) return 0;
    if (addr == RegStatus) return expected_status();
    if (addr == RegClOrdId) return clordid_next;
    if (addr == RegSessionState) return 32'(session_state);
    if (addr == RegCmdPending) return exp_pending;
    if (addr == RegCmdDone) return exp_done;
    if (addr == RegCmdResult) return exp_result;
    if (addr >= RegResult && addr < RegResult + 32) return exp_results[(addr-RegResult)/4];
    if (addr == RegEvqCount) return evq_model.size();
    if (addr >= RegEvqWord && addr < RegEvqWord + 16) begin
      if (evq_model.size() == 0) return 0;
      return event_word(evq_model[0], (addr - RegEvqWord) / 4);
    end
    if (addr >= RegCounter && addr < RegCounter + 'h200) return exp_counter[(addr-RegCounter)/4];
    return model.mirror[addr];
  endfunction

  // register access
  task automatic read_reg(int addr, output logic [31:0] data, output logic [1:0] resp);
    u_bfm.read(HostAddrWidth'(addr), data, resp);
  endtask

  task automatic check_reg(int addr, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit   [31:0] expected;
    read_reg(addr, data, resp);
    expected = expected_value(addr);
    if (model.mapped(addr)) begin
      check(resp == Okay && data === expected, $sformatf(
            "%s: 0x%03x read %h resp %0d, expected %h", what, addr, data, resp, expected));
    end else begin
      check(resp == SlvErr && data === '0, $sformatf(
            "%s: unmapped 0x%03x read %h resp %0d", what, addr, data, resp));
    end
  endtask

  task automatic write_reg(int addr, logic [31:0] data, string what);
    logic [1:0] resp;
    bit refused;
    refused = model.refused(addr, data, locked_now());
    u_bfm.write(HostAddrWidth'(addr), data, resp);
    check(resp == (refused ? SlvErr : Okay), $sformatf(
          "%s: write 0x%03x = %h resp %0d, expected %0d",
          what,
          addr,
          data,
          resp,
          refused ? SlvErr : Okay
          ));
    model.write(addr, data, locked_now());
  endtask

  task automatic check_all_rw(string what);
    foreach (model.info[addr]) begin
      if (model.info[addr].access == ACCESS_RW && addr != RegClOrdId) check_reg(addr, what);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // reset, with an access offered in the first cycle after it
  task automatic do_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] write_resp;
    bit   [31:0] value;
    rst_n <= 1'b0;
    u_bfm.idle();
    repeat (4) @(posedge clk);
    reset_expected();
    init_busy <= 1'b1;
    rst_n <= 1'b1;
    u_bfm.random_timing = 1'b0;
    value = $urandom();
    fork
      u_bfm.read(HostAddrWidth'(RegId), data, resp);
      u_bfm.write(HostAddrWidth'(RegGapTimer), value, write_resp);
      begin
        @(posedge clk);
        check(arvalid && awvalid && wvalid, "first cycle: access not offered");
        check(!arready && !awready && !wready && !bvalid && !rvalid,
              "first cycle: host port open in the first cycle after reset");
      end
    join
    u_bfm.random_timing = 1'b1;
    check(resp == Okay && data == 32'h4254_5701, $sformatf(
          "first cycle: ID read %h resp %0d", data, resp));
    check(write_resp == Okay, "first cycle: write refused");
    model.write(RegGapTimer, value, 1'b0);
    check_reg(RegGapTimer, "first cycle");
  endtask

  // sweep of the whole address space
  task automatic check_map(string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int addr = 0; addr < 'h1000; addr += 4) check_reg(addr, what);
    for (int i = 0; i < 20; i++) begin
      int addr = 4 * $urandom_range('h3FF, 0) + $urandom_range(3, 1);
      read_reg(addr, data, resp);
      check(resp == SlvErr && data == '0, $sformatf(
            "%s: misaligned 0x%03x read %h resp %0d", what, addr, data, resp));
    end
  endtask

  // outputs driven by the registers
  task automatic check_outputs(string what);
    for (int line = 0; line < NumLines; line++) begin
      btw_rx_line_cfg_t cfg = line == 0 ? rx_cfg_a : rx_cfg_b;
      for (int slot = 0; slot < NumSessions; slot++) begin
        check(cfg.ip_addr[slot] == model.mirror[line_ip(line, slot)], $sformatf(
              "%s: line %0d slot %0d address", what, line, slot));
        check(32'(cfg.udp_port[slot]) == model.mirror[line_port(line, slot)], $sformatf(
              "%s: line %0d slot %0d port", what, line, slot));
      end
    end
    for (int slot = 0; slot < NumSessions; slot++) begin
      check(session_id[slot] == model.mirror[RegSessionId+4*slot], $sformatf(
            "%s: session id %0d", what, slot));
    end
    check(gap_timer == model.mirror[RegGapTimer], {what, ": gap timer"});
    check(32'(scrub_interval) == model.mirror[RegScrubInterval], {what, ": scrub interval"});
    for (int i = 0; i < TplBytes; i++) begin
      bit [31:0] word = model.mirror[RegTemplate+4*(i/4)];
      check(tpl.bytes[i] == word[8*(i%4)+:8], $sformatf("%s: template byte %0d", what, i));
    end
    check(32'(tpl.length) == model.mirror[RegTplLength], {what, ": template length"});
    check(tpl.buy_code == model.mirror[RegSideCodes][7:0], {what, ": buy code"});
    check(tpl.sell_code == model.mirror[RegSideCodes][15:8], {what, ": sell code"});
    for (int f = 0; f < 4; f++) begin
      btw_field_cfg_t field;
      bit [31:0] reg_value = model.mirror[RegFieldSide+4*f];
      unique case (f)
        0: field = tpl.side;
        1: field = tpl.qty;
        2: field = tpl.clordid;
        default: field = tpl.instrument;
      endcase
      check(
          field.enable == reg_value[31] && field.little_endian == reg_value[8] &&
                field.offset == reg_value[6:0],
          $sformatf("%s: field %0d", what, f));
    end
  endtask

  function automatic bit [31:0] random_value(int addr);
    if (addr == RegTplLength) return $urandom_range(128, 9);
    return $urandom();
  endfunction

  task automatic test_register_access();
    int rw_addrs[$];
    foreach (model.info[addr]) begin
      if (model.info[addr].access == ACCESS_RW && addr != RegClOrdId) rw_addrs.push_back(addr);
    end
    rw_addrs.shuffle();
    foreach (rw_addrs[i]) write_reg(rw_addrs[i], random_value(rw_addrs[i]), "access");
    check_all_rw("access");
    check_outputs("access");

    // writes to read-only registers change nothing
    foreach (model.info[addr]) begin
      if (model.info[addr].access == ACCESS_RO) begin
        write_reg(addr, $urandom(), "read-only write");
        check_reg(addr, "read-only write");
      end
    end

    // and neither do writes to unmapped addresses
    for (int i = 0; i < 40; i++) begin
      int addr;
      do addr = 4 * $urandom_range('h3FF, 0); while (model.mapped(addr));
      write_reg(addr, $urandom(), "unmapped write");
    end
    for (int i = 0; i < 10; i++) begin
      logic [1:0] resp;
      int addr = 4 * $urandom_range('h3FF, 0) + $urandom_range(3, 1);
      u_bfm.write(HostAddrWidth'(addr), $urandom(), resp);
      check(resp == SlvErr, $sformatf("misaligned write 0x%03x resp %0d", addr, resp));
    end
    check_all_rw("after refused writes");
    check_outputs("after refused writes");
  endtask

  // template group while armed or with a message in flight
  task automatic test_locks();
    int locked_addrs[$];
    foreach (model.info[addr]) if (model.info[addr].locked) locked_addrs.push_back(addr);
    for (int round = 0; round < 2; round++) begin
      armed_force   <= round == 0;
      msg_in_flight <= round == 1;
      @(posedge clk);
      foreach (locked_addrs[i]) write_reg(locked_addrs[i], random_value(locked_addrs[i]), "locked");
      write_reg(RegGapTimer, $urandom(), "unlocked while locked");
      check_reg(RegStatus, "locked status");
      check_all_rw("locked");
    end
    armed_force   <= 1'b0;
    msg_in_flight <= 1'b0;
    @(posedge clk);
    check(clordid_log.size() == 0, "locked CLORDID write pulsed clordid_write");

    // length limits
    write_reg(RegTplLength, 8, "length 8");
    write_reg(RegTplLength, 9, "length 9");
    check_reg(RegTplLength, "length 9");
    write_reg(RegTplLength, 129, "length 129");
    write_reg(RegTplLength, 128, "length 128");
    write_reg(RegTplLength, 'h109, "length 0x109");
    write_reg(RegTplLength, 0, "length 0");
    check_reg(RegTplLength, "length 128");
    check_outputs("locks");
  endtask

  task automatic test_clordid();
    logic [ 1:0] resp;
    logic [31:0] data;
    for (int i = 0; i < 4; i++) begin
      bit [31:0] value = $urandom();
      clordid_log.delete();
      u_bfm.write(HostAddrWidth'(RegClOrdId), value, resp);
      check(resp == Okay, "CLORDID write refused");
      check(clordid_log.size() == 1 && clordid_log[0] == value, $sformatf(
            "CLORDID write: %0d pulses", clordid_log.size()));
      read_reg(RegClOrdId, data, resp);
      check(resp == Okay && data == value, $sformatf("CLORDID read %h, expected %h", data, value));
    end

    // a read in the cycle after the write handshake sees the write
    u_bfm.random_timing = 1'b0;
    for (int i = 0; i < 4; i++) begin
      bit [31:0] value = $urandom();
      int addr = i % 2 == 0 ? RegGapTimer : RegClOrdId;
      fork
        u_bfm.write(HostAddrWidth'(addr), value, resp);
        begin
          @(posedge clk);
          read_reg(addr, data, resp);
        end
      join
      model.write(addr, value, 1'b0);
      check(ar_handshake_cycle == w_handshake_cycle + 1, "write-read: read not one cycle later");
      check(data == value, $sformatf("write-read 0x%03x: read %h, expected %h", addr, data, value));
    end
    u_bfm.random_timing = 1'b1;
  endtask

  task automatic test_status();
    for (int i = 0; i < 16; i++) begin
      init_busy <= 1'($urandom());
      armed_force <= 1'($urandom());
      gap_inhibit <= 1'($urandom());
      msg_in_flight <= 1'($urandom());
      session_state <= 16'($urandom());
      @(posedge clk);
      check_reg(RegStatus, "status");
      check_reg(RegSessionState, "session state");
      check(host_inhibit == (exp_overflow || exp_index_lost), "host_inhibit");
    end
    init_busy <= 1'b0;
    armed_force <= 1'b0;
    gap_inhibit <= 1'b0;
    msg_in_flight <= 1'b0;
    @(posedge clk);
  endtask

  // commands
  typedef logic [31:0] args_t[8];

  function automatic args_t random_args();
    args_t args;
    foreach (args[i]) args[i] = $urandom();
    return args;
  endfunction

  task automatic set_args(args_t args);
    for (int i = 0; i < CmdArgs; i++) write_reg(RegCmdArg + 4 * i, args[i], "argument");
  endtask

  task automatic doorbell(logic [7:0] op);
    logic [1:0] resp;
    u_bfm.write(HostAddrWidth'(RegCmdOp), {24'($urandom()), op}, resp);
    check(resp == Okay, $sformatf("doorbell %02x resp %0d", op, resp));
  endtask

  task automatic wait_done(int target, string what);
    logic [31:0] data;
    logic [1:0] resp;
    int tries = 0;
    do begin
      read_reg(RegCmdDone, data, resp);
      tries++;
    end while (data != target && tries < 2000);
    check(resp == Okay && data == target, $sformatf(
          "%s: CMD_DONE %0d, expected %0d", what, data, target));
  endtask

  task automatic run_command(logic [7:0] op, args_t args);
    set_args(args);
    doorbell(op);
    exp_done++;
    wait_done(exp_done, $sformatf("command %02x", op));
  endtask

  function automatic btw_op_kind_e op_kind(logic [7:0] op);
    unique case (op)
      CmdLotWrite: return OP_LOT_WRITE;
      CmdLotRead: return OP_LOT_READ;
      CmdAdjust: return OP_ADJUST;
      CmdIocRemainder: return OP_IOC;
      CmdPosWrite: return OP_POS_WRITE;
      CmdPosRead: return OP_POS_READ;
      CmdUnfreeze: return OP_UNFREEZE;
      default: return OP_EVAL;
    endcase
  endfunction

  // independent form of the lot write checks
  function automatic btw_lot_reject_e lot_reason(logic [15:0] lot_bits, logic [1:0] mode,
                                                 logic [32:0] recip_bits, logic [31:0] band_bits);
    longint scale = 64'h1_0000_0000;
    longint lot = longint'(lot_bits);
    longint recip = longint'(recip_bits);
    longint band = longint'(band_bits);
    if (lot == 0) return LOT_REJ_LOT;
    if (lot * recip > scale || lot * (recip + 1) <= scale) return LOT_REJ_RECIP;
    if (mode == 3) return LOT_REJ_MODE;
    if (mode == 1 && band * 2 <= lot) return LOT_REJ_BAND;
    if (mode == 2 && band < lot) return LOT_REJ_BAND;
    return LOT_REJ_NONE;
  endfunction

  task automatic check_host_op(logic [7:0] op, args_t args, string what);
    btw_host_op_t issued;
    check(u_stub.host_log.size() == 1 && u_stub.host_rsp_log.size() == 1, $sformatf(
          "%s: %0d host ops issued", what, u_stub.host_log.size()));
    if (u_stub.host_log.size() != 1 || u_stub.host_rsp_log.size() != 1) return;
    issued = u_stub.host_log[0];
    check(issued.kind == op_kind(op) && issued.und == args[0][9:0], $sformatf(
          "%s: op kind %0d und %0d", what, issued.kind, issued.und));
    unique case (op)
      CmdAdjust: check(issued.value == {args[2], args[1]}, {what, ": adjust value"});
      CmdIocRemainder: begin
        check(issued.value == {{32{args[1][31]}}, args[1]}, {what, ": remainder value"});
      end
      CmdPosWrite: begin
        check(issued.value == {args[2], args[1]}, {what, ": residual"});
        check(issued.net_hedge == {args[4][15:0], args[3]}, {what, ": net hedge"});
      end
      CmdLotWrite: begin
        btw_lot_reject_e reason = lot_reason(
            args[1][15:0], args[1][17:16], {args[3][0], args[2]}, args[4]
        );
        check(
            issued.lot.lot == args[1][15:0] && issued.lot.mode == args[1][17:16] &&
                  issued.lot.recip == {args[3][0], args[2]} && issued.lot.band == args[4] &&
                  issued.lot.order_cap == args[5][15:0] && issued.lot.pos_cap == args[6] &&
                  issued.lot.instrument == args[7],
            {what, ": lot entry"});
        check(issued.lot_reject == reason, $sformatf(
              "%s: lot %0d mode %0d recip %0d band %0d reason %0d, expected %0d",
              what,
              args[1][15:0],
              args[1][17:16],
              {
                args[3][0], args[2]
              },
              args[4],
              issued.lot_reject,
              reason
              ));
      end
      default:   ;
    endcase
  endtask

  // expected result registers from what the stub answered
  function automatic void expect_results(logic [7:0] op);
    btw_host_rsp_t rsp;
    foreach (exp_results[i]) exp_results[i] = 0;
    unique case (op)
      CmdOptRead: begin
        btw_opt_entry_t entry = u_stub.opt_rsp_log[$].entry;
        exp_results[0] = {entry.index.valid, 21'b0, entry.index.und};
        exp_results[1] = entry.hedge_units;
        exp_results[2] = {30'b0, u_stub.opt_rsp_log[$].units_err, u_stub.opt_rsp_log[$].index_err};
      end
      CmdPosRead: begin
        rsp = u_stub.host_rsp_log[$];
        exp_results[0] = rsp.pos.residual[31:0];
        exp_results[1] = rsp.pos.residual[63:32];
        exp_results[2] = rsp.pos.net_hedge[31:0];
        exp_results[3] = {{16{rsp.pos.net_hedge[47]}}, rsp.pos.net_hedge[47:32]};
        exp_results[4] = 32'(rsp.frozen);
      end
      CmdLotRead: begin
        rsp = u_stub.host_rsp_log[$];
        exp_results[1] = {14'b0, rsp.lot.mode, rsp.lot.lot};
        exp_results[2] = rsp.lot.recip[31:0];
        exp_results[3] = 32'(rsp.lot.recip[32]);
        exp_results[4] = rsp.lot.band;
        exp_results[5] = 32'(rsp.lot.order_cap);
        exp_results[6] = rsp.lot.pos_cap;
        exp_results[7] = rsp.lot.instrument;
      end
      default: ;
    endcase
  endfunction

  task automatic check_results(string what);
    check_reg(RegCmdResult, what);
    for (int i = 0; i < CmdResults; i++) check_reg(RegResult + 4 * i, what);
    check_reg(RegCmdPending, what);
  endtask

  task automatic command_once(logic [7:0] op, args_t args);
    string what = $sformatf("command %02x", op);
    u_stub.clear_logs();
    run_command(op, args);
    exp_result = 32'(RES_OK);
    unique case (op)
      CmdOptWrite, CmdOptRead: begin
        check(u_stub.opt_log.size() == 1, {what, ": option requests"});
        if (u_stub.opt_log.size() == 1) begin
          check(
              u_stub.opt_log[0].write == (op == CmdOptWrite) &&
                    u_stub.opt_log[0].opt_id == args[0][13:0],
              {what, ": option request"});
          if (op == CmdOptWrite) begin
            check(
                u_stub.opt_log[0].entry.index.valid == args[1][31] &&
                      u_stub.opt_log[0].entry.index.und == args[1][9:0] &&
                      u_stub.opt_log[0].entry.hedge_units == args[2],
                {what, ": option entry"});
          end
        end
        if (op == CmdOptRead) expect_results(op);
      end
      CmdSessionEnable, CmdSessionDisable, CmdSessionResync: begin
        btw_ses_kind_e kind = op == CmdSessionEnable ? SES_ENABLE :
            op == CmdSessionDisable ? SES_DISABLE : SES_RESYNC;
        check(u_stub.ses_log.size() == 1, {what, ": session commands"});
        if (u_stub.ses_log.size() == 1) begin
          check(u_stub.ses_log[0].kind == kind && u_stub.ses_log[0].slot == args[0][2:0], {
                what, ": session command"});
          if (op != CmdSessionDisable) begin
            check(u_stub.ses_log[0].first_seq == {args[2], args[1]}, {what, ": first number"});
          end
        end
      end
      CmdLotWrite, CmdLotRead, CmdAdjust, CmdIocRemainder, CmdPosWrite, CmdPosRead, CmdUnfreeze,
          CmdEvaluate: begin
        check_host_op(op, args, what);
        if (u_stub.host_rsp_log.size() != 0) exp_result = 32'(u_stub.host_rsp_log[$].result);
        if (op == CmdLotWrite) begin
          bit rejected = lot_reason(
              args[1][15:0], args[1][17:16], {args[3][0], args[2]}, args[4]
          ) != LOT_REJ_NONE;
          check(exp_result == 32'(rejected), {what, ": lot write result"});
        end
        if (op == CmdPosRead || op == CmdLotRead) expect_results(op);
      end
      default: begin
        exp_result = 32'(RES_REJECTED);
        check(
            u_stub.opt_log.size() == 0 && u_stub.ses_log.size() == 0 && u_stub.host_log.size() == 0,
            {what, ": unknown op issued a request"});
      end
    endcase
    check_results(what);
  endtask

  task automatic test_commands();
    logic [7:0] ops[] = '{
        CmdOptWrite,
        CmdOptRead,
        CmdLotRead,
        CmdAdjust,
        CmdIocRemainder,
        CmdPosWrite,
        CmdPosRead,
        CmdUnfreeze,
        CmdEvaluate,
        CmdSessionEnable,
        CmdSessionDisable,
        CmdSessionResync,
        8'h00,
        8'h10,
        8'hFF
    };
    for (int round = 0; round < 6; round++) begin
      u_stub.ready_percent = round == 0 ? 100 : $urandom_range(90, 20);
      u_stub.host_ready_percent = round == 0 ? 100 : $urandom_range(90, 20);
      u_stub.host_latency = $urandom_range(12, 1);
      ops.shuffle();
      foreach (ops[i]) begin
        args_t args = random_args();
        if (round == 1) args[1][31] = 1'b1;
        command_once(ops[i], args);
      end
    end
  endtask

  task automatic lot_write(logic [15:0] lot, logic [1:0] mode, logic [32:0] recip,
                           logic [31:0] band);
    args_t args = random_args();
    args[1] = {14'($urandom()), mode, lot};
    args[2] = recip[31:0];
    args[3] = {31'($urandom()), recip[32]};
    args[4] = band;
    command_once(CmdLotWrite, args);
  endtask

  function automatic logic [32:0] reciprocal(logic [15:0] lot);
    return 33'((64'h1_0000_0000) / longint'(lot));
  endfunction

  task automatic test_lot_write();
    // each reason at its edge
    lot_write(0, 0, 0, 0);
    lot_write(0, 1, reciprocal(1), 5);
    lot_write(1, 0, 33'h1_0000_0000, 0);
    lot_write(1, 0, 33'h0_FFFF_FFFF, 0);
    lot_write(3, 0, reciprocal(3), 0);
    lot_write(3, 0, reciprocal(3) + 1, 0);
    lot_write(3, 0, reciprocal(3) - 1, 0);
    lot_write(65535, 0, reciprocal(65535), 0);
    lot_write(65535, 2, reciprocal(65535) + 1, 65535);
    lot_write(100, 3, reciprocal(100), 1000);
    lot_write(100, 1, reciprocal(100), 50);
    lot_write(100, 1, reciprocal(100), 51);
    lot_write(101, 1, reciprocal(101), 50);
    lot_write(101, 1, reciprocal(101), 51);
    lot_write(100, 2, reciprocal(100), 99);
    lot_write(100, 2, reciprocal(100), 100);
    lot_write(100, 0, reciprocal(100), 0);
    lot_write(4096, 1, reciprocal(4096), 32'hFFFF_FFFF);
    lot_write(4096, 1, reciprocal(4096) + 1, 3000);

    // random entries near the right reciprocal
    for (int i = 0; i < 60; i++) begin
      logic [15:0] lot = $urandom_range(4, 0) == 0 ? 16'($urandom_range(8, 0)) : 16'($urandom());
      longint recip = lot == 0 ? longint'($urandom()) : longint'(reciprocal(lot));
      recip += longint'($urandom_range(2, 0)) - 1;
      if (recip < 0) recip = 0;
      lot_write(lot, 2'($urandom()), 33'(recip), $urandom_range(4, 0
                ) == 0 ? $urandom() : 32'($urandom_range(2 * lot + 2, 0)));
    end
  endtask

  task automatic test_arm();
    args_t args = random_args();
    int evals;
    bit in_order = 1'b1;
    u_stub.host_ready_percent = 80;
    u_stub.host_latency = 10;
    u_stub.clear_logs();
    arm_pulses = 0;
    write_reg(RegTplLength, 9, "arm length");
    doorbell(CmdArm);
    exp_done++;
    set_args(args);
    doorbell(CmdPosRead);
    exp_done++;
    wait_done(exp_done, "arm then position read");
    check(arm_pulses == 1, $sformatf("arm: %0d arm pulses", arm_pulses));
    foreach (u_stub.host_log[i]) begin
      if (i < NumUnderlyings) begin
        if (u_stub.host_log[i].kind != OP_EVAL || u_stub.host_log[i].und != UndWidth'(i)) begin
          in_order = 1'b0;
        end
      end
    end
    evals = u_stub.host_log.size() - 1;
    check(evals == NumUnderlyings && in_order, $sformatf(
          "arm: %0d evaluations, in order %0d", evals, in_order));
    if (u_stub.host_log.size() != 0) begin
      check(u_stub.host_log[$].kind == OP_POS_READ && u_stub.host_log[$].und == args[0][9:0],
            "arm: position read not issued after the evaluations");
    end
    exp_result = 32'(RES_OK);
    expect_results(CmdPosRead);
    check_results("position read after arm");
    check_reg(RegStatus, "armed status");

    // disarm for the tests that follow
    doorbell(CmdKill);
    exp_done++;
    idle(2);
    check_reg(RegStatus, "after kill");
  endtask

  task automatic test_arm_rejected();
    u_stub.clear_logs();
    arm_pulses = 0;
    run_command(CmdArm, random_args());
    exp_result = 32'(RES_REJECTED);
    check(arm_pulses == 0 && u_stub.host_log.size() == 0, "arm with TPL_LENGTH 0 armed");
    check_results("arm with TPL_LENGTH 0");
  endtask

  task automatic test_queue_full();
    bit got;
    logic [1:0] resp;
    logic [31:0] data;
    bit in_order = 1'b1;
    u_stub.clear_logs();
    init_busy <= 1'b1;
    for (int i = 0; i < CmdQueueDepth; i++) begin
      args_t args = random_args();
      args[0] = i;
      set_args(args);
      doorbell(CmdEvaluate);
      exp_pending++;
    end
    check_reg(RegCmdPending, "full queue");
    check_reg(RegStatus, "full queue");

    // the ninth doorbell is held
    write_reg(RegCmdArg, CmdQueueDepth, "ninth argument");
    u_bfm.write_issue(HostAddrWidth'(RegCmdOp), 32'(CmdEvaluate));
    u_bfm.write_response(100, got, resp);
    check(!got, "full queue: doorbell answered while full");
    read_reg(RegCmdPending, data, resp);
    check(data == CmdQueueDepth, $sformatf("full queue: %0d pending", data));
    idle(20);
    init_busy <= 1'b0;
    u_bfm.write_response(2000, got, resp);
    check(got && resp == Okay, "full queue: doorbell not answered after a slot freed");
    exp_done += CmdQueueDepth + 1;
    exp_pending = 0;
    wait_done(exp_done, "full queue");
    foreach (u_stub.host_log[i]) if (u_stub.host_log[i].und != UndWidth'(i)) in_order = 1'b0;
    check(u_stub.host_log.size() == CmdQueueDepth + 1 && in_order, $sformatf(
          "full queue: %0d commands executed, in order %0d", u_stub.host_log.size(), in_order));
    exp_result = 32'(RES_OK);
    check_results("full queue");

    // a kill is answered even when the queue is full
    init_busy <= 1'b1;
    kill_pulses = 0;
    for (int i = 0; i < CmdQueueDepth; i++) doorbell(CmdUnfreeze);
    exp_pending = CmdQueueDepth;
    u_bfm.write_issue(HostAddrWidth'(RegCmdOp), 32'(CmdKill));
    u_bfm.write_response(20, got, resp);
    check(got && resp == Okay && kill_pulses == 1, "full queue: kill not executed at once");
    exp_done++;
    check_reg(RegCmdDone, "kill on a full queue");
    check_reg(RegCmdPending, "kill on a full queue");
    init_busy <= 1'b0;
    exp_done += CmdQueueDepth;
    exp_pending = 0;
    wait_done(exp_done, "drain after kill");
  endtask

  task automatic test_kill();
    args_t args = random_args();
    bit [9:0] first_und;
    bit [9:0] second_und;
    u_stub.clear_logs();
    arm_pulses  = 0;
    kill_pulses = 0;
    init_busy <= 1'b1;
    write_reg(RegTplLength, 16, "kill length");

    // queued arms are dropped
    first_und = args[0][9:0];
    set_args(args);
    doorbell(CmdEvaluate);
    doorbell(CmdArm);
    args[0] = $urandom();
    second_und = args[0][9:0];
    set_args(args);
    doorbell(CmdEvaluate);
    doorbell(CmdArm);
    doorbell(CmdOptWrite);
    exp_pending = 5;
    check_reg(RegCmdPending, "before kill");
    doorbell(CmdKill);
    exp_done++;
    exp_pending = 3;
    check(kill_pulses == 1, "kill: no kill pulse");
    check_reg(RegCmdDone, "kill");
    check_reg(RegCmdPending, "kill");
    init_busy <= 1'b0;
    exp_done += 3;
    exp_pending = 0;
    wait_done(exp_done, "kill");
    check(arm_pulses == 0, "kill: a queued arm was executed");
    check(u_stub.host_log.size() == 2 && u_stub.opt_log.size() == 1, $sformatf(
          "kill: %0d host ops, %0d option requests", u_stub.host_log.size(), u_stub.opt_log.size()
          ));
    if (u_stub.host_log.size() == 2) begin
      check(u_stub.host_log[0].und == first_und && u_stub.host_log[1].und == second_und,
            "kill: wrong commands kept");
    end

    // an executing arm is stopped
    u_stub.clear_logs();
    u_stub.host_ready_percent = 20;
    doorbell(CmdArm);
    while (u_stub.host_log.size() < 30) @(posedge clk);
    @(posedge clk);
    doorbell(CmdKill);
    exp_done += 2;
    wait_done(exp_done, "kill during arm");
    idle(40);
    check(arm_pulses == 1 && kill_pulses == 2, "kill during arm: pulses");
    check(u_stub.host_log.size() >= 30 && u_stub.host_log.size() < 60, $sformatf(
          "kill during arm: %0d evaluations", u_stub.host_log.size()));
    exp_result = 32'(RES_REJECTED);
    check_reg(RegCmdResult, "kill during arm");
    check_reg(RegCmdPending, "kill during arm");

    // a kill while another command executes drops the arms behind it
    u_stub.clear_logs();
    arm_pulses = 0;
    u_stub.host_ready_percent = 0;
    doorbell(CmdEvaluate);
    doorbell(CmdArm);
    doorbell(CmdEvaluate);
    doorbell(CmdArm);
    exp_pending = 4;
    check_reg(RegCmdPending, "kill behind a command");
    doorbell(CmdKill);
    exp_done++;
    exp_pending = 2;
    check_reg(RegCmdPending, "kill behind a command");
    u_stub.host_ready_percent = 70;
    exp_done += 2;
    exp_pending = 0;
    wait_done(exp_done, "kill behind a command");
    check(arm_pulses == 0 && u_stub.host_log.size() == 2, $sformatf(
          "kill behind a command: %0d arm pulses, %0d host ops", arm_pulses, u_stub.host_log.size()
          ));
    exp_result = 32'(RES_OK);
    check_results("kill behind a command");
  endtask

  // events
  function automatic btw_event_t random_event(bit critical);
    btw_event_t event_data;
    logic [7:0] event_type;
    if (critical) event_type = 8'($urandom_range(5, 1));
    else event_type = 8'($urandom_range('h13, 'h10));
    event_data.w0 = {event_type, 24'($urandom())};
    event_data.w1 = $urandom();
    event_data.w2 = $urandom();
    event_data.w3 = $urandom();
    return event_data;
  endfunction

  function automatic void admit(btw_event_t event_data);
    bit critical = event_data.w0[31:24] < 8'h10;
    if (evq_model.size() < (critical ? EvtQueueDepth : EvtQueueDepth - EvtCriticalReserve)) begin
      evq_model.push_back(event_data);
    end else if (critical) begin
      exp_overflow = 1'b1;
    end else begin
      exp_counter[68]++;
    end
  endfunction

  // one cycle of events, window first, held until the next call or quiet
  task automatic drive(bit [EventSources-1:0] mask, btw_event_t events[EventSources]);
    evt_win.valid <= mask[0];
    evt_pos.valid <= mask[1];
    evt_lot.valid <= mask[2];
    evt_tx.valid <= mask[3];
    evt_queue.valid <= mask[4];
    evt_win.event_data <= events[0];
    evt_pos.event_data <= events[1];
    evt_lot.event_data <= events[2];
    evt_tx.event_data <= events[3];
    evt_queue.event_data <= events[4];
    @(posedge clk);
  endtask

  // the same, with each event admitted to the model as it is raised
  task automatic raise(bit [EventSources-1:0] mask, btw_event_t events[EventSources]);
    for (int s = 0; s < EventSources; s++) begin
      if (mask[s]) begin
        admit(events[s]);
        if (s == 1 && events[s].w0[31:24] == EVT_OPT_INDEX_LOST) exp_index_lost = 1'b1;
      end
    end
    drive(mask, events);
  endtask

  // A valid is lowered only after the last cycle of a burst, so that no
  // variable gets two nonblocking writes in one time step.
  task automatic quiet();
    evt_win.valid <= 1'b0;
    evt_pos.valid <= 1'b0;
    evt_lot.valid <= 1'b0;
    evt_tx.valid <= 1'b0;
    evt_queue.valid <= 1'b0;
  endtask

  task automatic raise_one(int source, btw_event_t event_data);
    btw_event_t events[EventSources];
    foreach (events[i]) events[i] = random_event(0);
    events[source] = event_data;
    raise(EventSources'(1) << source, events);
  endtask

  task automatic check_head(string what);
    check_reg(RegEvqCount, what);
    for (int i = 0; i < 4; i++) check_reg(RegEvqWord + 4 * i, what);
    check(irq == (evq_model.size() != 0), {what, ": irq"});
  endtask

  task automatic pop_event(string what);
    check_head(what);
    write_reg(RegEvqPop, $urandom(), what);
    if (evq_model.size() != 0) void'(evq_model.pop_front());
  endtask

  task automatic drain_events(string what);
    while (evq_model.size() != 0) pop_event(what);
    check_head({what, ", empty"});
  endtask

  task automatic test_event_order();
    btw_event_t events[EventSources];
    // every source in one cycle, then single sources
    foreach (events[i]) events[i] = random_event(i % 2 == 1);
    raise('1, events);
    raise_one(4, random_event(1));
    raise_one(3, random_event(0));
    raise_one(0, random_event(1));
    raise_one(2, random_event(0));
    quiet();
    idle(8);
    drain_events("same cycle");

    // random traffic kept below the informational limit
    for (int i = 0; i < 120 && evq_model.size() < 40; i++) begin
      bit [EventSources-1:0] mask;
      for (int s = 0; s < EventSources; s++) begin
        mask[s]   = $urandom_range(9, 0) == 0;
        events[s] = random_event(1'($urandom()));
      end
      raise(mask, events);
    end
    quiet();
    idle(8);
    drain_events("random");
  endtask

  task automatic test_event_limits();
    logic [ 1:0] resp;
    logic [31:0] data;
    for (int i = 0; i < 50; i++) raise_one($urandom_range(EventSources - 1, 0), random_event(0));
    quiet();
    idle(8);
    check_reg(RegEvqCount, "informational limit");
    check_reg(RegCounter + 4 * (64 + CNT_PIPE_EVT_DROP), "informational drops");
    for (int i = 0; i < 17; i++) raise_one($urandom_range(EventSources - 1, 0), random_event(1));
    raise_one(2, random_event(0));
    quiet();
    idle(8);
    check_reg(RegEvqCount, "critical limit");
    check_reg(RegStatus, "overflow");
    check(host_inhibit, "overflow: no host inhibit");
    check_reg(RegCounter + 4 * (64 + CNT_PIPE_EVT_DROP), "drops when full");

    // a read in the cycle after the pop handshake sees the next event
    u_bfm.random_timing = 1'b0;
    for (int i = 0; i < 8; i++) begin
      fork
        u_bfm.write(HostAddrWidth'(RegEvqPop), 32'h1, resp);
        begin
          @(posedge clk);
          read_reg(RegEvqWord + 4 * (i % 4), data, resp);
        end
      join
      void'(evq_model.pop_front());
      check(resp == Okay && ar_handshake_cycle == w_handshake_cycle + 1,
            "prefetch: read not one cycle later");
      check(data == event_word(evq_model[0], i % 4), $sformatf(
            "prefetch: word %0d read %h, expected %h", i % 4, data, event_word(evq_model[0], i % 4)
            ));
    end
    u_bfm.random_timing = 1'b1;
    drain_events("limits");

    // the sticky bit stays until cleared
    check_reg(RegStatus, "overflow after drain");
    write_reg(RegStatusClear, 32'h10, "clear overflow");
    exp_overflow = 1'b0;
    check_reg(RegStatus, "overflow cleared");
    check(!host_inhibit, "overflow cleared: host inhibit");

    // an event lost in the positions' own buffer sets the same bit
    evt_pos.overflow <= 1'b1;
    @(posedge clk);
    evt_pos.overflow <= 1'b0;
    exp_overflow = 1'b1;
    idle(2);
    check_reg(RegStatus, "position overflow");
    check(host_inhibit, "position overflow: no host inhibit");
    check_reg(RegEvqCount, "position overflow");
    write_reg(RegStatusClear, 32'h10, "clear position overflow");
    exp_overflow = 1'b0;
    check_reg(RegStatus, "position overflow cleared");
    check(!host_inhibit, "position overflow cleared: host inhibit");

    // lost option index
    raise_one(1, '{w0: {EVT_OPT_INDEX_LOST, 24'h1234}, w1: 0, w2: 0, w3: 0});
    quiet();
    idle(4);
    check_reg(RegStatus, "index lost");
    check(host_inhibit, "index lost: no host inhibit");
    write_reg(RegStatusClear, 32'h20, "clear index lost");
    exp_index_lost = 1'b0;
    check_reg(RegStatus, "index lost cleared");
    drain_events("index lost");
  endtask

  // per-unit event FIFOs
  localparam int UnitFifoDepth = 4;

  typedef bit [EventSources-1:0] source_mask_t;

  // Events are numbered cycle * EventSources + source. How long an event
  // waits before the queue can take it, and whether a take makes room for an
  // event of the same unit in the same cycle, are left open by the
  // specification, so both are arguments.
  function automatic void fifo_outcome(source_mask_t masks[$], int take_delay, bit room_on_take,
                                       output int kept[$], output int lost);
    int waiting[$];
    int held[EventSources];
    kept.delete();
    lost = 0;
    foreach (held[s]) held[s] = 0;
    for (int t = 0; t < masks.size() || waiting.size() != 0; t++) begin
      int taken = -1;
      if (waiting.size() != 0 && waiting[0] / EventSources <= t - take_delay) begin
        taken = waiting[0] % EventSources;
      end

      // arrivals in the fixed unit order
      if (t < masks.size()) begin
        for (int s = 0; s < EventSources; s++) begin
          if (masks[t][s]) begin
            if (held[s] < UnitFifoDepth || (room_on_take && taken == s)) begin
              waiting.push_back(t * EventSources + s);
              held[s]++;
            end else begin
              lost++;
            end
          end
        end
      end

      // one take per cycle, oldest first
      if (taken < 0 && take_delay == 0 && waiting.size() != 0) taken = waiting[0] % EventSources;
      if (taken >= 0) begin
        kept.push_back(waiting.pop_front());
        held[taken]--;
      end
    end
  endfunction

  // One burst, a source mask for each cycle. The expected outcome must be the
  // same for every timing the model allows, otherwise the burst tests a
  // choice the specification does not make.
  task automatic fifo_burst(source_mask_t masks[$], bit overflows, string what);
    btw_event_t events[EventSources];
    btw_event_t raised[$];
    int kept[$];
    int lost;
    int other_kept[$];
    int other_lost;
    bit same;

    fifo_outcome(masks, 0, 1'b0, kept, lost);
    for (int delay = 0; delay < 4; delay++) begin
      for (int room = 0; room < 2; room++) begin
        fifo_outcome(masks, delay, 1'(room), other_kept, other_lost);
        same = other_kept.size() == kept.size() && other_lost == lost;
        if (same) foreach (kept[i]) if (other_kept[i] != kept[i]) same = 1'b0;
        check(same, $sformatf(
              "%s: outcome changes with take delay %0d, room on take %0d", what, delay, room));
      end
    end
    check((lost != 0) == overflows, $sformatf("%s: burst loses %0d events", what, lost));

    foreach (masks[t]) begin
      for (int s = 0; s < EventSources; s++) begin
        events[s] = random_event(1'($urandom()));
        raised.push_back(events[s]);
      end
      drive(masks[t], events);
    end
    quiet();
    idle(kept.size() + 16);

    foreach (kept[i]) admit(raised[kept[i]]);
    if (lost != 0) exp_overflow = 1'b1;
    check_reg(RegEvqCount, what);
    check_reg(RegStatus, what);
    check(host_inhibit == (exp_overflow || exp_index_lost), {what, ": host inhibit"});
    check_reg(RegCounter + 4 * (64 + CNT_PIPE_EVT_DROP), {what, ", drops"});
    drain_events(what);
  endtask

  task automatic clear_overflow(string what);
    write_reg(RegStatusClear, 32'h10, what);
    exp_overflow = 1'b0;
    check_reg(RegStatus, what);
    check(!host_inhibit, {what, ": host inhibit"});
  endtask

  task automatic test_event_fifo();
    source_mask_t masks[$];

    // every FIFO filled to its depth and no further
    masks.delete();
    repeat (UnitFifoDepth) masks.push_back(5'b11111);
    fifo_burst(masks, 1'b0, "fifo depth");

    // three units queue ahead while window and positions overflow together
    masks.delete();
    repeat (4) masks.push_back(5'b11100);
    repeat (8) masks.push_back(5'b00011);
    fifo_burst(masks, 1'b1, "window and positions overflow");
    check_reg(RegStatus, "fifo overflow after drain");
    clear_overflow("clear fifo overflow");
    masks.delete();
    repeat (UnitFifoDepth) masks.push_back(5'b11111);
    fifo_burst(masks, 1'b0, "fifo depth after clear");

    // lot table and egress, the egress one cycle later
    masks.delete();
    repeat (4) masks.push_back(5'b10011);
    masks.push_back(5'b00100);
    repeat (7) masks.push_back(5'b01100);
    masks.push_back(5'b01000);
    fifo_burst(masks, 1'b1, "lot table and egress overflow");
    clear_overflow("clear lot table and egress overflow");

    // order queue behind the other four
    masks.delete();
    repeat (4) masks.push_back(5'b01111);
    repeat (12) masks.push_back(5'b10000);
    fifo_burst(masks, 1'b1, "order queue overflow");
    clear_overflow("clear order queue overflow");
  endtask

  // bit flips in the event store, applied to every word
  task automatic flip_evq(logic [5:0] bit_index);
    for (int a = 0; a < EvtQueueDepth; a++) begin
      u_dut.u_evq.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[a][bit_index] ^= 1'b1;
    end
  endtask

  task automatic test_event_ecc();
    int events = 10;
    // the two oldest events are held in flops, the rest come back through the RAM
    for (int i = 0; i < events; i++) raise_one($urandom_range(3, 0), random_event(0));
    quiet();
    idle(8);
    flip_evq(3);
    exp_counter[48+CNT_ECC_EVQ_CORR] += events - 2;
    drain_events("single flips");
    check_reg(RegCounter + 4 * (48 + CNT_ECC_EVQ_CORR), "single flips");

    for (int i = 0; i < events; i++) raise_one($urandom_range(3, 0), random_event(0));
    quiet();
    idle(8);
    flip_evq(3);
    flip_evq(40);
    exp_counter[48+CNT_ECC_EVQ_UNCORR] += events - 2;
    for (int i = 0; i < events; i++) begin
      write_reg(RegEvqPop, 1, "double flips");
      void'(evq_model.pop_front());
    end
    check_head("double flips");
    check_reg(RegCounter + 4 * (48 + CNT_ECC_EVQ_UNCORR), "double flips");
    check_reg(RegCounter + 4 * (48 + CNT_ECC_EVQ_CORR), "double flips, corrected count");
  endtask

  // counter strobes
  bit strobes_on;

  always @(posedge clk) begin
    rx_cnt_a <= '0;
    rx_cnt_b <= '0;
    win_cnt  <= '0;
    ecc_cnt  <= '0;
    pipe_cnt <= '0;
    if (strobes_on) begin
      for (int i = 0; i < 128; i++) begin
        // the event queue counts its own faults and drops
        if (counter_mapped(i) && i != 56 && i != 57 && i != 68 && $urandom_range(3, 0) == 0) begin
          exp_counter[i]++;
          if (i < 16) rx_cnt_a[i] <= 1'b1;
          else if (i < 32) rx_cnt_b[i-16] <= 1'b1;
          else if (i < 48) win_cnt[i-32] <= 1'b1;
          else if (i < 64) ecc_cnt[i-48] <= 1'b1;
          else pipe_cnt[i-64] <= 1'b1;
        end
      end
    end
  end

  task automatic test_counters();
    strobes_on = 1'b1;
    idle(1500);
    strobes_on = 1'b0;
    idle(2);
    for (int i = 0; i < 128; i++) check_reg(RegCounter + 4 * i, "counters");
  endtask

  // reset with work in progress
  task automatic test_mid_reset();
    btw_event_t events[EventSources];
    init_busy <= 1'b1;
    for (int i = 0; i < 5; i++) doorbell(CmdEvaluate);
    foreach (events[i]) events[i] = random_event(0);
    strobes_on = 1'b1;
    fork
      raise('1, events);
      u_bfm.write_issue(HostAddrWidth'(RegGapTimer), 32'h1234);
    join
    quiet();
    strobes_on = 1'b0;
    u_stub.clear_logs();
    arm_pulses = 0;
    do_reset();
    init_busy <= 1'b0;
    idle(30);
    check_map("mid-traffic reset");
    check(u_stub.host_log.size() == 0 && arm_pulses == 0, "mid-traffic reset: queued work ran");
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    init_busy = 1'b1;
    armed_force = 1'b0;
    gap_inhibit = 1'b0;
    msg_in_flight = 1'b0;
    session_state = '0;
    strobes_on = 1'b0;
    cycle = 0;
    evt_win.valid = 1'b0;
    evt_pos.valid = 1'b0;
    evt_pos.overflow = 1'b0;
    evt_lot.valid = 1'b0;
    evt_tx.valid = 1'b0;
    evt_queue.valid = 1'b0;
    evt_win.event_data = '0;
    evt_pos.event_data = '0;
    evt_lot.event_data = '0;
    evt_tx.event_data = '0;
    evt_queue.event_data = '0;
    model = new(LineBEnable, Coalesce);

    do_reset();
    check_map("reset values");
    init_busy <= 1'b0;
    test_arm_rejected();
    test_register_access();
    test_locks();
    test_clordid();
    test_status();
    test_commands();
    test_lot_write();
    test_arm();
    test_queue_full();
    test_kill();
    test_event_order();
    test_event_limits();
    test_event_fifo();
    test_event_ecc();
    test_counters();
    test_mid_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "controller test failed");
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "controller test timed out");
  end

endmodule
