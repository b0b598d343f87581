module btw_tcp_conn_tb;
  import btw_tcp_pkg::*;

  localparam int TickCycles = 16;
  localparam logic [RtoWidth-1:0] RtoInit = 8;
  localparam logic [RtoWidth-1:0] RtoMax = 24;
  localparam logic [RetryWidth-1:0] RetryLimit = 2;
  localparam logic [RtoWidth-1:0] TimeWait = 3;

  typedef struct packed {
    btw_tcp_ctl_e kind;
    logic [ConnWidth-1:0] conn;
    logic [SeqWidth-1:0] seq;
  } ctl_rec_t;

  typedef struct packed {
    btw_tcp_resend_e kind;
    logic [ConnWidth-1:0] conn;
    logic [SeqWidth-1:0] seq;
    logic [MsgLenWidth-1:0] length;
  } resend_rec_t;

  typedef struct packed {
    btw_tcp_stop_e kind;
    logic [ConnWidth-1:0] conn;
  } stop_rec_t;

  logic clk;
  logic rst_n;

  always #1.28 clk = ~clk;

  btw_tcp_view_if view ();
  btw_tcp_seg_if seg_link ();
  btw_tcp_resend_if resend ();
  btw_tcp_ctl_if ctl ();
  btw_tcp_stop_if stop ();
  btw_tcp_cmd_if cmd_link ();
  btw_tcp_evt_if evt ();

  btw_tcp_conn u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .view  (view.conn),
      .seg   (seg_link.conn),
      .resend(resend.conn),
      .ctl   (ctl.conn),
      .stop  (stop.conn),
      .cmd   (cmd_link.conn),
      .evt   (evt.src)
  );

  // the other units' state, as this bench plays them
  logic [NumConns-1:0][SeqWidth-1:0] nxt;
  logic [NumConns-1:0][SeqWidth-1:0] sch;
  logic [NumConns-1:0][SeqWidth-1:0] max;
  logic [NumConns-1:0][SeqWidth-1:0] rcv_nxt;
  logic [NumConns-1:0] msg_pending;
  logic ctl_ready_en;
  logic resend_ready_en;
  int cycle;
  int tick_count;
  int errors;

  ctl_rec_t ctl_seen[$];
  resend_rec_t resend_seen[$];
  int resend_cycle[$];
  stop_rec_t stop_seen[$];
  btw_tcp_event_t evt_seen[$];

  assign view.nxt = nxt;
  assign view.spec = nxt;
  assign view.takes = '0;
  assign view.sch = sch;
  assign view.max = max;
  assign view.msg_pending = msg_pending;
  assign view.ack_sent = '0;
  assign view.rcv_nxt = rcv_nxt;
  assign view.ack_req = '0;
  assign view.max_frame = 14'd1514;

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      view.cfg[c] = '0;
      view.cfg[c].iss = 32'h1000_0000 * (c + 1) + 32'hFFF0;
      view.cfg[c].rto_init = RtoInit;
      view.cfg[c].rto_max = RtoMax;
      view.cfg[c].retry_limit = RetryLimit;
      view.cfg[c].time_wait = TimeWait;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      tick_count <= 0;
      view.tick <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      tick_count <= tick_count == TickCycles - 1 ? 0 : tick_count + 1;
      view.tick <= tick_count == TickCycles - 1;
    end
  end

  // msg_in and tx on OPEN, tx on a resend of new data
  always @(posedge clk) begin
    if (view.open_valid) begin
      nxt[view.open_conn] <= view.cfg[view.open_conn].iss + 1;
      sch[view.open_conn] <= view.cfg[view.open_conn].iss + 1;
      max[view.open_conn] <= view.cfg[view.open_conn].iss + 1;
    end
    if (resend.valid && resend.ready && resend.kind != ResendRetrans) begin
      sch[resend.conn_id] <= sch[resend.conn_id] + 32'(resend.length);
    end
  end

  // New data and probes may only read bytes committed at least 5 cycles
  // before the handshake, because the last word can still be on its way into
  // the buffer until then.
  localparam int NxtSettle = 5;

  logic [NxtSettle-1:0][NumConns-1:0][SeqWidth-1:0] nxt_history;

  always @(posedge clk) begin
    if (rst_n && resend.valid && resend.ready && resend.kind != ResendRetrans &&
        !seq_le(resend.seq + 32'(resend.length), nxt_history[NxtSettle-1][resend.conn_id])) begin
      fail($sformatf("resend %s %0d %h %0d reads past NXT %h of %0d cycles before",
                     resend.kind.name(), resend.conn_id, resend.seq, resend.length,
                     nxt_history[NxtSettle-1][resend.conn_id], NxtSettle));
    end
    nxt_history <= {nxt_history[NxtSettle-2:0], nxt};
  end

  // ready patterns and request records
  always @(posedge clk) begin
    ctl.ready <= ctl_ready_en && ($urandom_range(1, 0) == 1);
    resend.ready <= resend_ready_en && ($urandom_range(1, 0) == 1);
    if (rst_n && ctl.valid && ctl.ready) ctl_seen.push_back('{ctl.kind, ctl.conn_id, ctl.seq});
    if (rst_n && resend.valid && resend.ready) begin
      resend_seen.push_back('{resend.kind, resend.conn_id, resend.seq, resend.length});
      resend_cycle.push_back(cycle);
    end
    if (rst_n && evt.valid) evt_seen.push_back(evt.event_data);
  end

  // stop requests answered two cycles later with the final NXT
  assign stop.ready = 1'b1;

  logic [1:0] done_pipe;
  logic [1:0][ConnWidth-1:0] done_conn_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_pipe <= '0;
    end else begin
      done_pipe <= {done_pipe[0], stop.valid};
      done_conn_pipe <= {done_conn_pipe[0], stop.conn_id};
      if (stop.valid) stop_seen.push_back('{stop.kind, stop.conn_id});
    end
  end

  assign stop.done = done_pipe[1];
  assign stop.done_conn = done_conn_pipe[1];
  assign stop.done_nxt = nxt[done_conn_pipe[1]];

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  // one command, returns the accept
  task automatic command(input btw_tcp_cmd_e kind, input int conn, output logic accepted);
    cmd_link.valid = 1'b1;
    cmd_link.cmd = kind;
    cmd_link.conn_id = ConnWidth'(conn);
    #0.1;
    accepted = cmd_link.accept;
    step();
    cmd_link.valid = 1'b0;
    cmd_link.cmd   = CmdNone;
  endtask

  task automatic command_ok(input btw_tcp_cmd_e kind, input int conn);
    logic accepted;
    command(kind, conn, accepted);
    if (!accepted) fail($sformatf("command %s on %0d refused", kind.name(), conn));
  endtask

  task automatic command_refused(input btw_tcp_cmd_e kind, input int conn);
    logic accepted;
    command(kind, conn, accepted);
    if (accepted) fail($sformatf("command %s on %0d accepted", kind.name(), conn));
  endtask

  task automatic segment(input btw_tcp_seg_kind_e kind, input int conn, input logic [5:0] flags,
                         input logic [SeqWidth-1:0] seq, input logic [SeqWidth-1:0] ack,
                         input logic [WindowWidth-1:0] window, input logic fin_accepted = 1'b0,
                         input logic mss_present = 1'b0, input logic [MssWidth-1:0] mss = '0);
    seg_link.valid = 1'b1;
    seg_link.seg = '0;
    seg_link.seg.kind = kind;
    seg_link.seg.conn = ConnWidth'(conn);
    seg_link.seg.flags = flags;
    seg_link.seg.seq = seq;
    seg_link.seg.ack = ack;
    seg_link.seg.window = window;
    seg_link.seg.fin_accepted = fin_accepted;
    seg_link.seg.mss_present = mss_present;
    seg_link.seg.mss = mss;
    step();
    seg_link.valid = 1'b0;
    // frames are at least 8 cycles apart
    step(7);
  endtask

  task automatic expect_ctl(input btw_tcp_ctl_e kind, input int conn,
                            input logic [SeqWidth-1:0] seq, input int limit = 200);
    ctl_rec_t got;
    for (int i = 0; i < limit && ctl_seen.size() == 0; i++) step();
    if (ctl_seen.size() == 0) begin
      fail($sformatf("no %s for %0d", kind.name(), conn));
      return;
    end
    got = ctl_seen.pop_front();
    if (got.kind != kind || got.conn != ConnWidth'(conn) || got.seq != seq) begin
      fail($sformatf(
           "control %s %0d %h, expected %s %0d %h",
           got.kind.name(),
           got.conn,
           got.seq,
           kind.name(),
           conn,
           seq
           ));
    end
  endtask

  task automatic expect_resend(input btw_tcp_resend_e kind, input int conn,
                               input logic [SeqWidth-1:0] seq, input int length,
                               input int limit = 200);
    resend_rec_t got;
    int at;
    int start;
    start = cycle;
    for (int i = 0; i < limit && resend_seen.size() == 0; i++) step();
    if (resend_seen.size() == 0) begin
      fail($sformatf("no %s resend for %0d", kind.name(), conn));
      return;
    end
    got = resend_seen.pop_front();
    at  = resend_cycle.pop_front();
    if (got.kind != kind || got.conn != ConnWidth'(conn) || got.seq != seq ||
        got.length != MsgLenWidth'(length)) begin
      fail($sformatf(
           "resend %s %0d %h %0d, expected %s %0d %h %0d",
           got.kind.name(),
           got.conn,
           got.seq,
           got.length,
           kind.name(),
           conn,
           seq,
           length
           ));
    end
    if (at - start > limit) fail("resend late");
  endtask

  task automatic expect_stop(input btw_tcp_stop_e kind, input int conn, input int limit = 50);
    stop_rec_t got;
    for (int i = 0; i < limit && stop_seen.size() == 0; i++) step();
    if (stop_seen.size() == 0) begin
      fail($sformatf("no stop %s for %0d", kind.name(), conn));
      return;
    end
    got = stop_seen.pop_front();
    if (got.kind != kind || got.conn != ConnWidth'(conn)) begin
      fail($sformatf("stop %s %0d, expected %s %0d", got.kind.name(), got.conn, kind.name(), conn));
    end
  endtask

  task automatic expect_evt(input btw_tcp_evt_code_e code, input int conn, input logic [3:0] reason,
                            input logic [SeqWidth-1:0] value, input int limit = 50);
    btw_tcp_event_t got;
    for (int i = 0; i < limit && evt_seen.size() == 0; i++) step();
    if (evt_seen.size() == 0) begin
      fail($sformatf("no event %s for %0d", code.name(), conn));
      return;
    end
    got = evt_seen.pop_front();
    if (got.code != code || got.conn != ConnWidth'(conn) || got.reason != reason ||
        got.value != value) begin
      fail($sformatf(
           "event %0d %0d %0d %h, expected %s %0d %0d %h",
           got.code,
           got.conn,
           got.reason,
           got.value,
           code.name(),
           conn,
           reason,
           value
           ));
    end
  endtask

  task automatic expect_quiet(input int cycles);
    step(cycles);
    if (ctl_seen.size() != 0) fail($sformatf("unexpected control %s", ctl_seen[0].kind.name()));
    if (resend_seen.size() != 0) fail("unexpected resend");
    if (stop_seen.size() != 0) fail("unexpected stop");
    if (evt_seen.size() != 0) fail("unexpected event");
    ctl_seen.delete();
    resend_seen.delete();
    resend_cycle.delete();
    stop_seen.delete();
    evt_seen.delete();
  endtask

  function automatic logic [SeqWidth-1:0] iss_of(input int conn);
    return view.cfg[conn].iss;
  endfunction

  function automatic btw_tcp_state_e state_of(input int conn);
    return view.state[conn];
  endfunction

  task automatic expect_state(input int conn, input btw_tcp_state_e want);
    if (state_of(conn) != want) begin
      fail($sformatf("connection %0d in %s, expected %s", conn, state_of(conn).name(), want.name()
           ));
    end
  endtask

  localparam logic [5:0] Ack = 6'(1 << FlagAck);
  localparam logic [5:0] SynAck = 6'((1 << FlagAck) | (1 << FlagSyn));
  localparam logic [5:0] Rst = 6'(1 << FlagRst);
  localparam logic [5:0] FinAck = 6'((1 << FlagAck) | (1 << FlagFin));

  // open conn and take the venue's SYN-ACK
  task automatic establish(input int conn, input logic [SeqWidth-1:0] peer_iss,
                           input logic [WindowWidth-1:0] window, input int mss);
    command_ok(CmdOpen, conn);
    expect_state(conn, StSynSent);
    expect_ctl(CtlSyn, conn, iss_of(conn));
    rcv_nxt[conn] = peer_iss + 1;
    segment(SegSynAck, conn, SynAck, peer_iss, iss_of(conn) + 1, window, 1'b0, mss != 0,
            MssWidth'(mss));
    expect_state(conn, StEstablished);
    if (view.una[conn] != iss_of(conn) + 1) fail("UNA after SYN-ACK");
    if (view.snd_wnd[conn] != window) fail("window after SYN-ACK");
    if (view.mss[conn] != MssWidth'(mss != 0 ? mss : DefaultMss)) fail("MSS after SYN-ACK");
    expect_evt(EvtEstablished, conn, 0, peer_iss + 1);
  endtask

  // the handshake, deferred data, fast retransmit, close and TIME-WAIT
  task automatic test_lifecycle();
    int c;
    logic [SeqWidth-1:0] base;
    logic [SeqWidth-1:0] peer;
    c = 2;
    peer = 32'h7000_0000;
    command_refused(CmdClose, c);
    command_refused(CmdAbort, c);
    establish(c, peer, 16'd4000, 1460);
    base   = iss_of(c) + 1;

    // committed data not yet sent goes out in segments of 512
    nxt[c] = base + 700;
    expect_resend(ResendNew, c, base, 512);
    expect_resend(ResendNew, c, base + 512, 188);
    max[c] = base + 700;

    // three duplicate ACKs resend one segment from UNA, limit 4 cycles of the third
    segment(SegAck, c, Ack, peer + 1, base, 16'd4000);
    segment(SegAck, c, Ack, peer + 1, base, 16'd4000);
    seg_link.valid = 1'b1;
    seg_link.seg = '0;
    seg_link.seg.kind = SegAck;
    seg_link.seg.conn = ConnWidth'(c);
    seg_link.seg.flags = Ack;
    seg_link.seg.seq = peer + 1;
    seg_link.seg.ack = base;
    seg_link.seg.window = 16'd4000;
    step();
    seg_link.valid = 1'b0;
    begin
      int start;
      start = cycle;
      resend_ready_en = 1'b1;
      for (int i = 0; i < 10 && !resend.valid; i++) step();
      if (!resend.valid || cycle - start > 4)
        fail($sformatf("fast retransmit after %0d cycles", cycle - start));
    end
    expect_resend(ResendRetrans, c, base, 512);

    // a partial ACK resends the next segment
    step(6);
    segment(SegAck, c, Ack, peer + 1, base + 512, 16'd4000);
    expect_resend(ResendRetrans, c, base + 512, 188);
    segment(SegAck, c, Ack, peer + 1, base + 700, 16'd4000);
    if (view.una[c] != base + 700) fail("UNA after full ACK");
    expect_quiet(40);

    // an ACK for bytes never sent is answered
    segment(SegAck, c, Ack, peer + 1, base + 900, 16'd4000);
    expect_ctl(CtlAck, c, base + 700);
    if (view.una[c] != base + 700) fail("UNA moved on an ACK beyond MAX");

    // CLOSE: the FIN at the final NXT once MAX has reached it
    nxt[c] = base + 800;
    command_ok(CmdClose, c);
    expect_state(c, StFinWait1);
    expect_stop(StopClose, c);
    expect_resend(ResendNew, c, base + 700, 100);
    step(20);
    if (ctl_seen.size() != 0) fail("FIN before MAX reached NXT");
    max[c] = base + 800;
    expect_ctl(CtlFin, c, base + 800, 40);
    segment(SegAck, c, Ack, peer + 1, base + 801, 16'd4000);
    expect_state(c, StFinWait2);
    rcv_nxt[c] = peer + 2;
    segment(SegInOrder, c, FinAck, peer + 1, base + 801, 16'd4000, 1'b1);
    expect_state(c, StTimeWait);
    for (int i = 0; i < (int'(TimeWait) + 2) * TickCycles && state_of(c) != StClosed; i++) step();
    expect_state(c, StClosed);
    expect_stop(StopClosed, c);
    expect_evt(EvtClosed, c, CloseNormal, base + 800);
    expect_quiet(20);
  endtask

  // retransmission timer, backoff and the retry limit
  task automatic test_retry_limit();
    int c;
    logic [SeqWidth-1:0] base;
    c = 5;
    establish(c, 32'h0100_0000, 16'd1000, 0);
    base   = iss_of(c) + 1;
    nxt[c] = base + 64;
    sch[c] = base + 64;
    max[c] = base + 64;
    for (int r = 0; r < RetryLimit; r++) begin
      expect_resend(ResendRetrans, c, base, 64, 40 * TickCycles);
      if (view.retries[c] != RetryWidth'(r + 1)) fail("retry count");
    end
    for (int i = 0; i < 40 * TickCycles && state_of(c) != StClosed; i++) step();
    expect_state(c, StClosed);
    expect_ctl(CtlRstAck, c, base + 64);
    expect_stop(StopClosed, c);
    expect_evt(EvtClosed, c, CloseRetryLimit, base + 64);
    expect_quiet(20);
  endtask

  // refused SYN-ACK, RST in SYN-SENT, abort, RST in, buffer error, probes
  task automatic test_resets();
    int c;
    logic [SeqWidth-1:0] base;
    c = 1;
    command_ok(CmdOpen, c);
    expect_ctl(CtlSyn, c, iss_of(c));
    segment(SegBadAck, c, SynAck, 32'h55, 32'h1234, 16'd100);
    expect_ctl(CtlRst, c, 32'h1234);
    expect_evt(EvtSynRefused, c, 0, 32'h1234);
    expect_state(c, StSynSent);
    command_ok(CmdAbort, c);
    expect_state(c, StClosed);
    expect_ctl(CtlRst, c, iss_of(c) + 1);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, iss_of(c) + 1);

    // RST in ESTABLISHED closes without an RST
    establish(c, 32'h200, 16'd100, 0);
    segment(SegRst, c, Rst, 32'h201, 32'h0, 16'd0);
    expect_state(c, StClosed);
    expect_stop(StopClosed, c);
    expect_evt(EvtClosed, c, CloseRstIn, iss_of(c) + 1);
    expect_quiet(20);

    // ABORT in ESTABLISHED
    establish(c, 32'h300, 16'd100, 0);
    base   = iss_of(c) + 1;
    max[c] = base + 10;
    sch[c] = base + 10;
    nxt[c] = base + 10;
    command_ok(CmdAbort, c);
    expect_ctl(CtlRstAck, c, base + 10);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, base + 10);
    expect_quiet(20);

    // send buffer error
    establish(c, 32'h400, 16'd100, 0);
    resend.error = 1'b1;
    resend.error_conn = ConnWidth'(c);
    step();
    resend.error = 1'b0;
    expect_state(c, StClosed);
    expect_ctl(CtlRstAck, c, iss_of(c) + 1);
    expect_stop(StopClosed, c);
    expect_evt(EvtClosed, c, CloseBufError, iss_of(c) + 1);
    expect_quiet(20);

    // zero window: a probe from the timer, not counted as a retry
    establish(c, 32'h500, 16'd0, 0);
    base   = iss_of(c) + 1;
    nxt[c] = base + 30;
    expect_resend(ResendProbe, c, base, 1, 20 * TickCycles);
    if (view.retries[c] != '0) fail("probe counted as a retry");
    max[c] = base + 1;
    segment(SegAck, c, Ack, 32'h501, base + 1, 16'd20);
    expect_resend(ResendNew, c, base + 1, 20);
    expect_quiet(10);
    command_ok(CmdAbort, c);
    expect_ctl(CtlRstAck, c, base + 1);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, base + 30);
  endtask

  // the timer stops once nothing is outstanding, and the next send starts it at RTO_INIT
  task automatic test_timer_idle();
    int c;
    int sent;
    logic [SeqWidth-1:0] base;
    c = 3;
    establish(c, 32'hB00, 16'd0, 0);
    base = iss_of(c) + 1;

    // deferred data on a zero window runs the timer for most of RTO_INIT
    nxt[c] = base + 30;
    expect_quiet((int'(RtoInit) - 3) * TickCycles);

    // the window opens before the probe, and the data goes as new data
    segment(SegAck, c, Ack, 32'hB01, base, 16'd100);
    expect_resend(ResendNew, c, base, 30);

    // nothing is outstanding until MAX moves, so no timer may expire
    expect_quiet((int'(RtoInit) + 2) * TickCycles);

    // a timer left running from the zero window would expire early here
    max[c] = base + 30;
    sent = cycle;
    for (int i = 0; i < (int'(RtoInit) + 3) * TickCycles && resend_seen.size() == 0; i++) step();
    if (resend_cycle.size() != 0 && resend_cycle[0] - sent < (int'(RtoInit) - 1) * TickCycles) begin
      fail($sformatf("retransmission %0d cycles after the send, before RTO_INIT",
                     resend_cycle[0] - sent));
    end
    expect_resend(ResendRetrans, c, base, 30, 0);

    segment(SegAck, c, Ack, 32'hB01, base + 30, 16'd100);
    expect_quiet((int'(RtoInit) + 2) * TickCycles);
    command_ok(CmdAbort, c);
    expect_ctl(CtlRstAck, c, base + 30);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, base + 30);
  endtask

  // a message on its way to the fast path holds deferred data back
  task automatic test_pending();
    int c;
    logic [SeqWidth-1:0] base;
    c = 7;
    establish(c, 32'h900, 16'd2000, 0);
    base = iss_of(c) + 1;
    msg_pending[c] = 1'b1;
    nxt[c] = base + 40;
    expect_quiet(30);
    msg_pending[c] = 1'b0;
    expect_resend(ResendNew, c, base, 40);
    command_ok(CmdAbort, c);
    expect_ctl(CtlRstAck, c, base);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, base + 40);
  endtask

  // commits 1 to 4 cycles apart while older deferred data is being read
  task automatic test_settle();
    int c;
    logic [SeqWidth-1:0] base;
    c = 4;
    establish(c, 32'hA00, 16'd8000, 1460);
    base = iss_of(c) + 1;
    for (int i = 0; i < 48; i++) begin
      nxt[c] = nxt[c] + 24;
      step(1 + i % 4);
    end
    for (int i = 0; i < 300 && sch[c] != nxt[c]; i++) step();
    if (sch[c] != nxt[c]) fail($sformatf("deferred data left at %h, NXT %h", sch[c], nxt[c]));
    resend_seen.delete();
    resend_cycle.delete();
    command_ok(CmdAbort, c);
    expect_ctl(CtlRstAck, c, base);
    expect_stop(StopAbort, c);
    expect_evt(EvtClosed, c, CloseHostAbort, nxt[c]);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    nxt = '0;
    sch = '0;
    max = '0;
    rcv_nxt = '0;
    msg_pending = '0;
    ctl_ready_en = 1'b1;
    resend_ready_en = 1'b1;
    cmd_link.valid = 1'b0;
    cmd_link.cmd = CmdNone;
    cmd_link.conn_id = '0;
    seg_link.valid = 1'b0;
    seg_link.seg = '0;
    resend.error = 1'b0;
    resend.error_conn = '0;
    step(4);
    rst_n = 1'b1;
    step(2);

    test_lifecycle();
    test_retry_limit();
    test_resets();
    test_pending();
    test_timer_idle();
    test_settle();

    step(20);
    if (errors == 0) $display("unit-tcp-conn: passed");
    else $display("unit-tcp-conn: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("unit-tcp-conn: timeout");
    $finish;
  end

endmodule
