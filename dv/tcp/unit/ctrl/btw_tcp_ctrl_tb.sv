module btw_tcp_ctrl_tb;
  timeunit 1ns; timeprecision 1ps;

  import btw_tcp_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam int CfgRegs = 12;
  localparam int Timeout = 50;

  logic clk = 1'b0;
  logic rst_n;

  always #1.28 clk = ~clk;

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

  btw_tcp_view_if view ();
  btw_tcp_cmd_if cmd ();
  btw_tcp_evt_if evt ();
  btw_tcp_count_t count;

  btw_tcp_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .irq           (irq),
      .view          (view.ctrl),
      .cmd           (cmd.ctrl),
      .evt           (evt.ctrl),
      .count         (count)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
    if (errors >= 10) $fatal(1, "btw_tcp_ctrl_tb: FAIL, stopped after %0d errors", errors);
  endtask

  task automatic expect_word(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: %h, expected %h", what, got, want));
  endtask

  // connection unit model: command acceptance by state
  always_comb begin
    case (cmd.cmd)
      CmdOpen:  cmd.accept = view.state[cmd.conn_id] == StClosed;
      CmdClose: cmd.accept = view.state[cmd.conn_id] inside {StEstablished, StCloseWait};
      CmdAbort: cmd.accept = view.state[cmd.conn_id] != StClosed;
      default:  cmd.accept = 1'b0;
    endcase
  end

  // host port, driven between clock edges
  task automatic send_channel(input bit is_data, input logic [31:0] value, input int delay);
    int cycle = 0;
    repeat (delay) @(negedge clk);
    if (is_data) begin
      wdata  = value;
      wstrb  = 4'($urandom());
      wvalid = 1'b1;
    end else begin
      awaddr  = HostAddrWidth'(value);
      awvalid = 1'b1;
    end
    forever begin
      #0.2;
      if (is_data ? wready : awready) break;
      @(negedge clk);
      if (++cycle == Timeout) begin
        fail("write channel never ready");
        break;
      end
    end
    @(negedge clk);
    if (is_data) wvalid = 1'b0;
    else awvalid = 1'b0;
  endtask

  task automatic host_write(input logic [HostAddrWidth-1:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int cycle = 0;
    case ($urandom_range(
        2
    ))
      0: begin
        fork
          send_channel(1'b0, 32'(addr), 0);
          send_channel(1'b1, data, 0);
        join
      end
      1: begin
        fork
          send_channel(1'b0, 32'(addr), 0);
          send_channel(1'b1, data, $urandom_range(1, 4));
        join
      end
      default: begin
        fork
          send_channel(1'b0, 32'(addr), $urandom_range(1, 4));
          send_channel(1'b1, data, 0);
        join
      end
    endcase
    repeat ($urandom_range(2)) @(negedge clk);
    bready = 1'b1;
    forever begin
      #0.2;
      if (bvalid) break;
      @(negedge clk);
      if (++cycle == Timeout) begin
        fail("no write response");
        break;
      end
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic host_read(input logic [HostAddrWidth-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int cycle = 0;
    araddr  = addr;
    arvalid = 1'b1;
    forever begin
      #0.2;
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
    rready = 1'b1;
    forever begin
      #0.2;
      if (rvalid) break;
      @(negedge clk);
      if (++cycle == Timeout) begin
        fail("no read response");
        break;
      end
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic check_write(input logic [HostAddrWidth-1:0] addr, input logic [31:0] data,
                             input logic [1:0] want);
    logic [1:0] resp;
    host_write(addr, data, resp);
    checks++;
    if (resp !== want) fail($sformatf("write %h: response %b, expected %b", addr, resp, want));
  endtask

  task automatic check_read(input logic [HostAddrWidth-1:0] addr, input logic [31:0] want,
                            input logic [1:0] want_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    host_read(addr, data, resp);
    checks++;
    if (resp !== want_resp)
      fail($sformatf("read %h: response %b, expected %b", addr, resp, want_resp));
    expect_word($sformatf("read %h", addr), data, want);
  endtask

  // counter pulses and commands as seen by the testbench
  bit counting = 1'b0;
  int unsigned counter_model[NumCounters];
  int commands_seen = 0;
  btw_tcp_cmd_e last_cmd;
  logic [ConnWidth-1:0] last_conn;
  int ticks = 0;
  int last_tick = 0;
  int tick_gap = 0;
  int cycle_count = 0;

  always @(negedge clk) begin
    logic [NumCounters-1:0] pulses;
    if (rst_n) begin
      cycle_count++;
      #0.2;
      pulses = count;
      for (int i = 0; i < NumCounters; i++) begin
        if (pulses[NumCounters-1-i]) counter_model[i]++;
      end
      if (cmd.valid) begin
        commands_seen++;
        last_cmd  = cmd.cmd;
        last_conn = cmd.conn_id;
      end
      if (view.tick) begin
        ticks++;
        tick_gap  = cycle_count - last_tick;
        last_tick = cycle_count;
      end
      if (counting) count = btw_tcp_count_t'(NumCounters'($urandom()) & NumCounters'($urandom()));
      else count = '0;
    end
  end

  // configuration words as the register map gives them
  logic [31:0] cfg_model[NumConns][CfgRegs];

  function automatic logic [31:0] cfg_mask(input int index);
    case (index)
      0, 2: return 32'h0000_FFFF;
      4: return 32'h0001_FFFF;
      11: return 32'hFFFF_00FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic check_cfg_view(input int conn);
    btw_tcp_conn_cfg_t cfg = view.cfg[conn];
    logic [31:0] m[CfgRegs];
    m = cfg_model[conn];
    expect_word("local mac", 32'(cfg.local_mac[47:32]), m[0]);
    expect_word("local mac", cfg.local_mac[31:0], m[1]);
    expect_word("remote mac", 32'(cfg.remote_mac[47:32]), m[2]);
    expect_word("remote mac", cfg.remote_mac[31:0], m[3]);
    expect_word("tag", {15'b0, cfg.tag_enable, cfg.tag_tci}, m[4]);
    expect_word("local ip", cfg.local_ip, m[5]);
    expect_word("remote ip", cfg.remote_ip, m[6]);
    expect_word("ports", {cfg.local_port, cfg.remote_port}, m[7]);
    expect_word("iss", cfg.iss, m[8]);
    expect_word("window", {cfg.local_mss, cfg.rcv_window}, m[9]);
    expect_word("rto", {cfg.rto_max, cfg.rto_init}, m[10]);
    expect_word("retry", {cfg.time_wait, 8'b0, cfg.retry_limit}, m[11]);
  endtask

  function automatic logic [HostAddrWidth-1:0] conn_reg(input int conn, input int offset);
    return HostAddrWidth'(32'h400 + 32'h80 * conn + offset);
  endfunction

  function automatic btw_tcp_state_e random_state();
    return btw_tcp_state_e'($urandom_range(8));
  endfunction

  task automatic randomize_view();
    for (int c = 0; c < NumConns; c++) begin
      view.state[c]     = $urandom_range(1) ? StClosed : random_state();
      view.takes[c]     = 1'($urandom());
      view.una[c]       = $urandom();
      view.max[c] = $urandom();
      view.sch[c]       = $urandom();
      view.nxt[c]       = $urandom();
      view.spec[c]      = $urandom();
      view.snd_wnd[c]   = 16'($urandom());
      view.mss[c]       = 16'($urandom());
      view.rcv_nxt[c]   = $urandom();
      view.retries[c]   = 8'($urandom());
    end
  endtask

  logic [HostAddrWidth-1:0] unmapped[14] = '{
      12'h024,
      12'h0FC,
      12'h14C,
      12'h1FC,
      12'h3FC,
      12'h001,
      12'h006,
      12'h430,
      12'h43C,
      12'h464,
      12'h47C,
      12'h7FC,
      12'h800,
      12'hFFC
  };

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    btw_tcp_event_t events[$];

    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    evt.valid = 1'b0;
    evt.event_data = '0;
    count = '0;
    randomize_view();
    foreach (counter_model[i]) counter_model[i] = 0;
    foreach (cfg_model[c, r]) cfg_model[c][r] = '0;

    // requests wait through reset and the cycle after it
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #0.2;
    checks++;
    if (awready || wready || arready) fail("host port ready in the cycle after reset");
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    @(negedge clk);

    // reset values
    check_read(RegId, IdValue, Okay);
    check_read(RegStatus, 32'd0, Okay);
    check_read(RegTick, 32'd390, Okay);
    check_read(RegMaxFrame, 32'd1514, Okay);
    check_read(RegIrqEnable, 32'd0, Okay);
    check_read(RegEvtHead, 32'd0, Okay);
    check_read(RegEvtValue, 32'd0, Okay);
    check_read(RegCommand, 32'd0, Okay);
    check_read(RegEvtPop, 32'd0, Okay);
    for (int i = 0; i < NumCounters; i++) check_read(HostAddrWidth'(32'h100 + 4 * i), 32'd0, Okay);
    for (int c = 0; c < NumConns; c++) begin
      for (int r = 0; r < CfgRegs; r++) check_read(conn_reg(c, 4 * r), 32'd0, Okay);
    end

    // unmapped addresses and read-only registers
    foreach (unmapped[i]) begin
      check_read(unmapped[i], 32'd0, SlvErr);
      check_write(unmapped[i], $urandom(), SlvErr);
    end
    check_write(RegId, 32'd0, SlvErr);
    check_write(RegEvtHead, 32'd0, SlvErr);
    check_write(RegEvtValue, 32'd0, SlvErr);
    check_write(RegCounterBase, 32'd0, SlvErr);
    for (int r = 0; r < 9; r++)
    check_write(conn_reg($urandom_range(7), 'h40 + 4 * r), 32'd0, SlvErr);

    // configuration, applied only while CLOSED
    for (int n = 0; n < 300; n++) begin
      automatic int c = $urandom_range(NumConns - 1);
      automatic int r = $urandom_range(CfgRegs - 1);
      automatic logic [31:0] value = $urandom();
      automatic bit closed;
      if ($urandom_range(7) == 0) randomize_view();
      closed = view.state[c] == StClosed;
      check_write(conn_reg(c, 4 * r), value, closed ? Okay : SlvErr);
      if (closed) cfg_model[c][r] = value & cfg_mask(r);
      check_read(conn_reg(c, 4 * r), cfg_model[c][r], Okay);
      check_cfg_view(c);
    end

    // status registers read the view
    for (int n = 0; n < 40; n++) begin
      automatic int c = $urandom_range(NumConns - 1);
      randomize_view();
      check_read(conn_reg(c, 'h40), {23'b0, view.takes[c], 4'b0, 4'(view.state[c])}, Okay);
      check_read(conn_reg(c, 'h44), view.una[c], Okay);
      check_read(conn_reg(c, 'h48), view.max[c], Okay);
      check_read(conn_reg(c, 'h4C), view.sch[c], Okay);
      check_read(conn_reg(c, 'h50), view.nxt[c], Okay);
      check_read(conn_reg(c, 'h54), view.spec[c], Okay);
      check_read(conn_reg(c, 'h58), {view.mss[c], view.snd_wnd[c]}, Okay);
      check_read(conn_reg(c, 'h5C), view.rcv_nxt[c], Okay);
      check_read(conn_reg(c, 'h60), 32'(view.retries[c]), Okay);
    end

    // commands
    for (int n = 0; n < 100; n++) begin
      automatic int c = $urandom_range(NumConns - 1);
      automatic btw_tcp_cmd_e op = btw_tcp_cmd_e'($urandom_range(3));
      automatic int pulses_before = commands_seen;
      automatic bit accepted;
      randomize_view();
      case (op)
        CmdOpen:  accepted = view.state[c] == StClosed;
        CmdClose: accepted = view.state[c] == StEstablished || view.state[c] == StCloseWait;
        CmdAbort: accepted = view.state[c] != StClosed;
        default:  accepted = 1'b0;
      endcase
      data = (32'($urandom_range(255)) << 10) | (32'(op) << 8) | (32'($urandom_range(31)) << 3) |
          32'(c);
      check_write(RegCommand, data, accepted ? Okay : SlvErr);
      checks++;
      if (commands_seen != pulses_before + (op == CmdNone ? 0 : 1))
        fail($sformatf("%0d command pulses for one write", commands_seen - pulses_before));
      else if (op != CmdNone && (last_cmd != op || int'(last_conn) != c))
        fail("command pulse with the wrong command or connection");
    end

    // MAX_FRAME range
    check_write(RegMaxFrame, 32'd63, SlvErr);
    check_write(RegMaxFrame, 32'd64, Okay);
    check_read(RegMaxFrame, 32'd64, Okay);
    check_write(RegMaxFrame, 32'd16384, SlvErr);
    check_write(RegMaxFrame, 32'h0001_0040, SlvErr);
    check_write(RegMaxFrame, 32'd16383, Okay);
    expect_word("max_frame view", 32'(view.max_frame), 32'd16383);
    check_write(RegMaxFrame, 32'd1500, Okay);
    check_read(RegMaxFrame, 32'd1500, Okay);

    // TICK: the reset period, a short one, one, and none
    repeat (800) @(negedge clk);
    expect_word("tick gap at reset", tick_gap, 390);
    check_write(RegTick, 32'd7, Okay);
    repeat (30) @(negedge clk);
    expect_word("tick gap", tick_gap, 7);
    check_write(RegTick, 32'h0001_0001, Okay);
    check_read(RegTick, 32'd1, Okay);
    repeat (5) @(negedge clk);
    expect_word("tick gap", tick_gap, 1);
    check_write(RegTick, 32'd0, Okay);
    ticks = 0;
    repeat (500) @(negedge clk);
    expect_word("ticks with TICK zero", ticks, 0);
    check_write(RegTick, 32'd390, Okay);

    // events: the queue keeps 16, the rest are lost and set the overflow bit
    check_write(RegIrqEnable, 32'd1, Okay);
    checks++;
    if (irq) fail("irq with the queue empty");
    for (int n = 0; n < EvqDepth + 4; n++) begin
      btw_tcp_event_t e;
      e.code   = btw_tcp_evt_code_e'($urandom_range(1, 4));
      e.conn   = 3'($urandom());
      e.reason = 4'($urandom_range(4));
      e.value  = $urandom();
      if (n < EvqDepth) events.push_back(e);
      @(negedge clk);
      evt.valid      = 1'b1;
      evt.event_data = e;
      if ($urandom_range(1)) begin
        @(negedge clk);
        evt.valid = 1'b0;
      end
    end
    @(negedge clk);
    evt.valid = 1'b0;
    repeat (2) @(negedge clk);
    checks++;
    if (!irq) fail("no irq with events queued");
    check_read(RegStatus, 32'd1, Okay);
    while (events.size() != 0) begin
      automatic btw_tcp_event_t e = events.pop_front();
      check_read(RegEvtHead, {1'b1, 3'b0, 4'(e.code), 5'b0, e.conn, 12'b0, e.reason}, Okay);
      check_read(RegEvtValue, e.value, Okay);
      check_write(RegEvtPop, $urandom(), Okay);
    end
    check_read(RegEvtHead, 32'd0, Okay);
    check_write(RegEvtPop, $urandom(), Okay);
    repeat (2) @(negedge clk);
    checks++;
    if (irq) fail("irq with the queue empty and overflow not enabled");
    check_write(RegIrqEnable, 32'd3, Okay);
    repeat (2) @(negedge clk);
    checks++;
    if (!irq) fail("no irq for the overflow bit");
    check_write(RegStatus, 32'd0, Okay);
    check_read(RegStatus, 32'd1, Okay);
    check_write(RegStatus, 32'd1, Okay);
    check_read(RegStatus, 32'd0, Okay);
    repeat (2) @(negedge clk);
    checks++;
    if (irq) fail("irq after the overflow bit was cleared");

    // counters under random pulses, read while counting and compared at rest
    counting = 1'b1;
    for (int n = 0; n < 50; n++) begin
      host_read(HostAddrWidth'(32'h100 + 4 * $urandom_range(NumCounters - 1)), data, resp);
    end
    counting = 1'b0;
    repeat (3) @(negedge clk);
    for (int i = 0; i < NumCounters; i++) begin
      check_read(HostAddrWidth'(32'h100 + 4 * i), counter_model[i], Okay);
    end

    if (errors == 0) $display("btw_tcp_ctrl_tb: PASS, %0d checks", checks);
    else $error("btw_tcp_ctrl_tb: FAIL, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
