module btw_tcp_rx_tb;
  import btw_tcp_pkg::*;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    btw_tcp_seg_t seg;
    bit check_mss;
  } seg_exp_t;

  typedef struct {
    int dest;
    bit discard;
    bytes_t data;
  } pkt_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic           [DataWidth-1:0] mac_rx_tdata;
  logic           [KeepWidth-1:0] mac_rx_tkeep;
  logic                           mac_rx_tvalid;
  logic                           mac_rx_tready;
  logic                           mac_rx_tlast;
  logic                           mac_rx_tuser;
  logic           [DataWidth-1:0] m_rx_tdata;
  logic           [KeepWidth-1:0] m_rx_tkeep;
  logic                           m_rx_tvalid;
  logic                           m_rx_tready;
  logic                           m_rx_tlast;
  logic                           m_rx_tuser;
  logic           [ConnWidth-1:0] m_rx_tdest;
  btw_tcp_count_t                 count;

  btw_tcp_view_if view ();
  btw_tcp_seg_if seg ();

  btw_tcp_rx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_rx_tdata (mac_rx_tdata),
      .mac_rx_tkeep (mac_rx_tkeep),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .mac_rx_tlast (mac_rx_tlast),
      .mac_rx_tuser (mac_rx_tuser),
      .m_rx_tdata   (m_rx_tdata),
      .m_rx_tkeep   (m_rx_tkeep),
      .m_rx_tvalid  (m_rx_tvalid),
      .m_rx_tready  (m_rx_tready),
      .m_rx_tlast   (m_rx_tlast),
      .m_rx_tuser   (m_rx_tuser),
      .m_rx_tdest   (m_rx_tdest),
      .view         (view.rx),
      .seg          (seg.rx),
      .count        (count)
  );

  // model of the receive side, from the specification
  logic [SeqWidth-1:0] rcv[NumConns];
  btw_tcp_state_e st[NumConns];
  btw_tcp_state_e mst[NumConns];
  seg_exp_t seg_exp[$];
  pkt_t pkt_exp[$];
  int cnt_exp[string];
  int cnt_got[string];
  int errors = 0;
  int ready_pct = 100;
  int fifo_used = 0;
  bit hold_ready = 0;
  int segs_checked = 0;
  int pkts_checked = 0;
  bit next_mss_present = 0;
  logic [MssWidth-1:0] next_mss = '0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("%0t btw_tcp_rx_tb: error: %s", $time, msg);
  endtask

  function automatic string show(input btw_tcp_seg_t v);
    return $sformatf(
        "%s conn %0d flags %h seq %h ack %h win %0d len %0d fin %0d",
        v.kind.name(),
        v.conn,
        v.flags,
        v.seq,
        v.ack,
        v.window,
        v.length,
        v.fin_accepted
    );
  endfunction

  function automatic void bump(input string name);
    if (cnt_exp.exists(name)) cnt_exp[name]++;
    else cnt_exp[name] = 1;
  endfunction

  always_comb begin
    for (int c = 0; c < NumConns; c++) view.state[c] = st[c];
  end

  initial begin
    for (int c = 0; c < NumConns; c++) begin
      mst[c] = StClosed;
      view.cfg[c] = '0;
      view.cfg[c].local_ip = 32'h0a00_0001 + c;
      view.cfg[c].remote_ip = 32'hc0a8_0101 + c;
      view.cfg[c].local_port = 16'd40000 + 16'(c);
      view.cfg[c].remote_port = 16'd9000;
      view.cfg[c].iss = 32'h1000_0000 * c + 32'h0123;
      st[c] = StClosed;
    end
    view.open_valid = 1'b0;
    view.open_conn  = '0;
  end

  // frames
  function automatic logic [15:0] csum(input bytes_t b);
    logic [31:0] s;
    s = 0;
    for (int i = 0; i < b.size(); i += 2) begin
      s += {b[i], i + 1 < b.size() ? b[i+1] : 8'h00};
    end
    while (s[31:16] != 0) s = s[15:0] + s[31:16];
    return ~s[15:0];
  endfunction

  function automatic void put16(ref bytes_t b, input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t b, input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  typedef struct {
    int conn;
    bit tag;
    logic [5:0] flags;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [15:0] window;
    bytes_t opts;
    bytes_t pay;
    int pad;
    bit bad_ip_sum;
    bit bad_tcp_sum;
    bit mac_err;
    bit short_frame;
    bit wrong_port;
  } frame_t;

  function automatic bytes_t build(input frame_t f);
    bytes_t b, ip, tcp, pseudo;
    logic [15:0] total;
    logic [15:0] s;
    for (int i = 0; i < 12; i++) b.push_back(8'(i + 1));
    if (f.tag) begin
      put16(b, EtherTypeTag);
      put16(b, 16'h0123);
    end
    put16(b, EtherTypeIpv4);
    total = 16'(40 + f.opts.size() + f.pay.size());
    ip.push_back(8'h45);
    ip.push_back(8'h00);
    put16(ip, total);
    put16(ip, 16'h0000);
    put16(ip, 16'h4000);
    ip.push_back(8'd64);
    ip.push_back(8'd6);
    put16(ip, 16'h0000);
    put32(ip, view.cfg[f.conn].remote_ip);
    put32(ip, view.cfg[f.conn].local_ip);
    s = csum(ip);
    if (f.bad_ip_sum) s ^= 16'h0100;
    ip[10] = s[15:8];
    ip[11] = s[7:0];
    put16(tcp, view.cfg[f.conn].remote_port);
    put16(tcp, view.cfg[f.conn].local_port + (f.wrong_port ? 16'd77 : 16'd0));
    put32(tcp, f.seq);
    put32(tcp, f.ack);
    tcp.push_back(8'((5 + f.opts.size() / 4) << 4));
    tcp.push_back(8'(f.flags));
    put16(tcp, f.window);
    put16(tcp, 16'h0000);
    put16(tcp, 16'h0000);
    foreach (f.opts[i]) tcp.push_back(f.opts[i]);
    foreach (f.pay[i]) tcp.push_back(f.pay[i]);
    for (int i = 12; i < 20; i++) pseudo.push_back(ip[i]);
    pseudo.push_back(8'h00);
    pseudo.push_back(8'd6);
    put16(pseudo, 16'(tcp.size()));
    foreach (tcp[i]) pseudo.push_back(tcp[i]);
    s = csum(pseudo);
    if (f.bad_tcp_sum) s ^= 16'h0001;
    tcp[16] = s[15:8];
    tcp[17] = s[7:0];
    foreach (ip[i]) b.push_back(ip[i]);
    foreach (tcp[i]) b.push_back(tcp[i]);
    while (b.size() < 60 || b.size() < f.pad) b.push_back(8'h00);
    // cut the last byte of the datagram
    if (f.short_frame) b = b[0:(f.tag?17 : 13)+int'(total)-1];
    return b;
  endfunction

  // expected outcome of a frame
  function automatic void expect_frame(input frame_t f);
    bit rst, syn, ack, fin, data_state, in_order, seq_eq;
    int len, gap, need;
    btw_tcp_seg_t e;
    pkt_t p;
    // a frame that fails only at its end has delivered its payload, which is then discarded
    if (f.mac_err || f.bad_tcp_sum || f.short_frame) begin
      if (f.mac_err) bump("drop_mac");
      else if (f.short_frame) bump("drop_ip");
      else bump("drop_tcp");
      gap = int'(rcv[f.conn] - f.seq);
      if (!f.wrong_port && mst[f.conn] inside {StEstablished, StFinWait1, StFinWait2}
          && f.pay.size() > 0 && gap >= 0 && gap < f.pay.size() && !f.flags[FlagRst]
          && !f.flags[FlagSyn] && f.flags[FlagAck]
          && (f.pay.size() - gap + 7) / 8 <= RxFifoEntries - fifo_used
          && !(f.short_frame && f.pay.size() - gap <= 1)) begin
        p.dest = f.conn;
        p.discard = 1;
        pkt_exp.push_back(p);
        fifo_used += (f.pay.size() - gap + 7) / 8;
      end
      return;
    end
    if (f.bad_ip_sum) begin
      bump("drop_ip");
      return;
    end
    if (f.wrong_port || mst[f.conn] == StClosed) begin
      bump("drop_match");
      return;
    end
    bump("frames");
    rst = f.flags[FlagRst];
    syn = f.flags[FlagSyn];
    ack = f.flags[FlagAck];
    fin = f.flags[FlagFin];
    len = f.pay.size();
    gap = int'(rcv[f.conn] - f.seq);
    seq_eq = rcv[f.conn] == f.seq;
    in_order = len == 0 ? seq_eq : (rcv[f.conn] - f.seq) < 32'(len);
    data_state = mst[f.conn] inside {StEstablished, StFinWait1, StFinWait2};
    e = '0;
    e.conn = ConnWidth'(f.conn);
    e.flags = f.flags;
    e.seq = f.seq;
    e.ack = f.ack;
    e.window = f.window;
    e.length = 12'(len);
    if (mst[f.conn] == StSynSent) begin
      if (rst && !(ack && f.ack == view.cfg[f.conn].iss + 1)) begin
        bump("drop_seq");
        return;
      end
      if (rst) begin
        e.kind = SegRst;
        mst[f.conn] = StClosed;
      end else if (ack && f.ack != view.cfg[f.conn].iss + 1) e.kind = SegBadAck;
      else if (syn && ack) begin
        e.kind = SegSynAck;
        rcv[f.conn] = f.seq + 1;
        mst[f.conn] = StEstablished;
      end else e.kind = SegOther;
    end else if (rst) begin
      if (!seq_eq) begin
        bump("drop_seq");
        return;
      end
      e.kind = SegRst;
      mst[f.conn] = StClosed;
    end else if (syn || !ack) e.kind = SegOther;
    else if (len == 0 && !fin) e.kind = SegAck;
    else if (!data_state || !in_order) begin
      e.kind = SegOutOfOrder;
      bump("drop_seq");
    end else begin
      need = (len - gap + 7) / 8;
      if (len > 0 && need > RxFifoEntries - fifo_used) begin
        bump("drop_fifo");
        return;
      end
      e.kind = SegInOrder;
      e.fin_accepted = fin;
      if (len > 0) begin
        p.dest = f.conn;
        p.discard = 0;
        p.data = f.pay[gap:len-1];
        pkt_exp.push_back(p);
        fifo_used += need;
      end
      rcv[f.conn] = f.seq + 32'(len) + 32'(fin);
      if (fin && mst[f.conn] == StEstablished) mst[f.conn] = StCloseWait;
    end
    if (e.kind == SegSynAck) begin
      e.mss_present = next_mss_present;
      e.mss = next_mss;
    end
    seg_exp.push_back('{seg: e, check_mss: e.kind == SegSynAck});
  endfunction

  // MAC driver
  int gap_pct = 0;
  longint unsigned cycle = 0;
  longint unsigned last_end[$];

  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic last;
    logic user;
  } mac_beat_t;

  mac_beat_t mac_q[$];
  bit in_reset_drive = 0;

  task automatic send(input frame_t f);
    bytes_t b;
    mac_beat_t m;
    b = build(f);
    expect_frame(f);
    for (int i = 0; i < b.size(); i += 8) begin
      m.last = i + 8 >= b.size();
      m.user = f.mac_err && m.last;
      for (int l = 0; l < 8; l++) begin
        m.data[8*l+:8] = i + l < b.size() ? b[i+l] : 8'h00;
        m.keep[l] = i + l < b.size();
      end
      mac_q.push_back(m);
    end
    while (mac_q.size() > 2) @(posedge clk);
  endtask

  // one beat a cycle from the queue, with random gaps
  always @(posedge clk) begin
    if (!in_reset_drive) begin
      if (mac_rx_tvalid && mac_rx_tready) void'(mac_q.pop_front());
      if (mac_q.size() > 0 && !(gap_pct > 0 && $urandom_range(99) < gap_pct)) begin
        mac_rx_tvalid <= 1'b1;
        mac_rx_tdata  <= mac_q[0].data;
        mac_rx_tkeep  <= mac_q[0].keep;
        mac_rx_tlast  <= mac_q[0].last;
        mac_rx_tuser  <= mac_q[0].user;
      end else if (!(mac_rx_tvalid && !mac_rx_tready)) begin
        mac_rx_tvalid <= 1'b0;
      end
    end
  end

  // monitors
  always @(posedge clk) begin
    if (rst_n && mac_rx_tvalid && mac_rx_tready && mac_rx_tlast) last_end.push_back(cycle);
    if (rst_n && (count.rx_frames || count.rx_drop_mac || count.rx_drop_ip || count.rx_drop_tcp
        || count.rx_drop_match)) begin
      if (last_end.size() == 0) fail("verdict without a frame");
      else if (cycle - last_end.pop_front() != 2) fail("verdict not 2 cycles after tlast");
    end
  end

  bit debug = 0;


  always @(posedge clk) begin
    if (rst_n && debug && count != '0) $display("%0t count %p", $time, count);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (count.rx_frames) cnt_got["frames"] = cnt_got.exists("frames") ? cnt_got["frames"] + 1 : 1;
      if (count.rx_drop_mac)
        cnt_got["drop_mac"] = cnt_got.exists("drop_mac") ? cnt_got["drop_mac"] + 1 : 1;
      if (count.rx_drop_ip)
        cnt_got["drop_ip"] = cnt_got.exists("drop_ip") ? cnt_got["drop_ip"] + 1 : 1;
      if (count.rx_drop_tcp)
        cnt_got["drop_tcp"] = cnt_got.exists("drop_tcp") ? cnt_got["drop_tcp"] + 1 : 1;
      if (count.rx_drop_match)
        cnt_got["drop_match"] = cnt_got.exists("drop_match") ? cnt_got["drop_match"] + 1 : 1;
      if (count.rx_drop_seq)
        cnt_got["drop_seq"] = cnt_got.exists("drop_seq") ? cnt_got["drop_seq"] + 1 : 1;
      if (count.rx_drop_fifo)
        cnt_got["drop_fifo"] = cnt_got.exists("drop_fifo") ? cnt_got["drop_fifo"] + 1 : 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && seg.valid) begin
      seg_exp_t e;
      if (seg_exp.size() == 0) fail("unexpected summary");
      else begin
        e = seg_exp.pop_front();
        segs_checked++;
        if (seg.seg.kind != e.seg.kind || seg.seg.conn != e.seg.conn || seg.seg.seq != e.seg.seq
            || seg.seg.ack != e.seg.ack || seg.seg.window != e.seg.window
            || seg.seg.flags != e.seg.flags || seg.seg.length != e.seg.length
            || seg.seg.fin_accepted != e.seg.fin_accepted) begin
          fail($sformatf("summary %s, expected %s", show(seg.seg), show(e.seg)));
        end
        if (e.check_mss && (seg.seg.mss_present != e.seg.mss_present
            || (e.seg.mss_present && seg.seg.mss != e.seg.mss))) begin
          fail($sformatf(
               "mss %0d/%0d, expected %0d/%0d",
               seg.seg.mss_present,
               seg.seg.mss,
               e.seg.mss_present,
               e.seg.mss
               ));
        end
        // the connection unit's part
        if (seg.seg.kind == SegSynAck) st[seg.seg.conn] <= StEstablished;
        if (seg.seg.kind == SegRst) st[seg.seg.conn] <= StClosed;
        if (seg.seg.fin_accepted && st[seg.seg.conn] == StEstablished)
          st[seg.seg.conn] <= StCloseWait;
      end
      if (view.rcv_nxt[seg.seg.conn] != rcv[seg.seg.conn] && seg_exp.size() == 0) begin
        fail($sformatf("RCV.NXT %h, expected %h", view.rcv_nxt[seg.seg.conn], rcv[seg.seg.conn]));
      end
    end
  end

  bytes_t got;

  always @(posedge clk) begin
    if (!rst_n) got.delete();
    else if (m_rx_tvalid && m_rx_tready) begin
      pkt_t p;
      for (int l = 0; l < 8; l++) if (m_rx_tkeep[l]) got.push_back(m_rx_tdata[8*l+:8]);
      if (!m_rx_tlast && m_rx_tkeep != 8'hff) fail("partial beat before the last");
      if (m_rx_tlast) begin
        if (pkt_exp.size() == 0)
          fail($sformatf(
               "unexpected m_rx packet user %0d dest %0d bytes %0d",
               m_rx_tuser,
               m_rx_tdest,
               got.size()
               ));
        else begin
          p = pkt_exp.pop_front();
          pkts_checked++;
          if (m_rx_tuser != p.discard || m_rx_tdest != (p.dest < 0 ? '0 : ConnWidth'(p.dest))) begin
            fail($sformatf(
                 "packet user %0d dest %0d, expected %0d %0d",
                 m_rx_tuser,
                 m_rx_tdest,
                 p.discard,
                 p.dest
                 ));
          end else if (!p.discard && got != p.data) begin
            fail($sformatf(
                 "packet of %0d bytes differs from the expected %0d", got.size(), p.data.size()));
          end
        end
        if (p.dest >= 0) fifo_used -= (got.size() + 7) / 8;
        got.delete();
      end
    end
  end

  always @(posedge clk) begin
    m_rx_tready <= !hold_ready && $urandom_range(99) < ready_pct;
  end

  // stimulus helpers
  function automatic bytes_t payload(input int n);
    bytes_t b;
    for (int i = 0; i < n; i++) b.push_back(8'($urandom));
    return b;
  endfunction

  function automatic frame_t seg_frame(input int c, input logic [5:0] flags, input logic [31:0] seq,
                                       input bytes_t pay);
    frame_t f;
    f.conn = c;
    f.tag = $urandom_range(1);
    f.flags = flags;
    f.seq = seq;
    f.ack = view.cfg[c].iss + 1;
    f.window = 16'(1000 + c);
    f.opts.delete();
    f.pay = pay;
    f.pad = 0;
    f.bad_ip_sum = 0;
    f.bad_tcp_sum = 0;
    f.mac_err = 0;
    f.short_frame = 0;
    f.wrong_port = 0;
    return f;
  endfunction

  localparam logic [5:0] Ack = 6'h10;
  localparam logic [5:0] AckPsh = 6'h18;
  localparam logic [5:0] SynAck = 6'h12;
  localparam logic [5:0] FinAck = 6'h11;
  localparam logic [5:0] Rst = 6'h04;

  task automatic open_conn(input int c, input int opt_form, input bit tag);
    frame_t f;
    logic [15:0] mss;
    st[c] = StSynSent;
    mst[c] = StSynSent;
    mss = 16'(1000 + $urandom_range(400));
    f = seg_frame(c, SynAck, $urandom, payload(0));
    f.tag = tag;
    case (opt_form)
      0: f.opts = {8'd2, 8'd4, mss[15:8], mss[7:0]};
      1: f.opts = {8'd1, 8'd1, 8'd4, 8'd2, 8'd2, 8'd4, mss[15:8], mss[7:0]};
      2:
      f.opts = {
        8'd8,
        8'd10,
        8'd2,
        8'd4,
        8'd2,
        8'd4,
        8'd2,
        8'd4,
        8'd2,
        8'd4,
        8'd1,
        8'd3,
        8'd3,
        8'd2,
        8'd2,
        8'd4,
        mss[15:8],
        mss[7:0],
        8'd0,
        8'd0
      };
      3:
      f.opts = {
        8'd1,
        8'd1,
        8'd1,
        8'd3,
        8'd3,
        8'd2,
        8'd4,
        8'd2,
        8'd8,
        8'd10,
        8'd1,
        8'd2,
        8'd3,
        8'd4,
        8'd5,
        8'd6,
        8'd7,
        8'd8,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd1,
        8'd2,
        8'd4,
        mss[15:8],
        mss[7:0],
        8'd0,
        8'd0,
        8'd0,
        8'd0,
        8'd0
      };
      default: f.opts = {8'd1, 8'd1, 8'd3, 8'd3, 8'd2, 8'd4, 8'd2, 8'd4};
    endcase
    next_mss_present = opt_form != 4;
    next_mss = mss;
    send(f);
  endtask

  // reset with the MAC in mid-frame, which the unit must skip
  task automatic do_reset();
    pkt_t p;
    in_reset_drive = 1;
    mac_q.delete();
    rst_n <= 1'b0;
    mac_rx_tvalid <= 1'b1;
    mac_rx_tlast <= 1'b0;
    mac_rx_tuser <= 1'b0;
    mac_rx_tdata <= '1;
    mac_rx_tkeep <= '1;
    repeat (3) @(posedge clk);
    for (int c = 0; c < NumConns; c++) rcv[c] = '0;
    pkt_exp.delete();
    p.dest = -1;
    p.discard = 1;
    pkt_exp.push_back(p);
    fifo_used = 0;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    mac_rx_tlast <= 1'b1;
    @(posedge clk);
    mac_rx_tvalid <= 1'b0;
    mac_rx_tlast  <= 1'b0;
    @(posedge clk);
    last_end.delete();
    in_reset_drive = 0;
  endtask

  task automatic drain();
    int idle;
    idle = 0;
    while (mac_q.size() != 0) @(posedge clk);
    while (idle < 2000 && (pkt_exp.size() != 0 || seg_exp.size() != 0)) begin
      @(posedge clk);
      idle++;
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    frame_t f;
    int seed;
    logic [31:0] base;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    do_reset();

    // opening, MSS in every option position
    for (int c = 0; c < 5; c++) open_conn(c, c, c[0]);
    drain();

    // in-order data back to back, both alignments
    for (int i = 0; i < 60; i++) begin
      int c;
      c = $urandom_range(4);
      send(seg_frame(c, AckPsh, rcv[c], payload($urandom_range(1, 80))));
    end
    drain();

    // overlaps, old and future data, RSTs, FIN, pure ACKs
    for (int i = 0; i < 200; i++) begin
      int c, len, pick;
      c = $urandom_range(4);
      len = $urandom_range(0, 300);
      pick = $urandom_range(9);
      base = rcv[c];
      case (pick)
        0: f = seg_frame(c, AckPsh, base - 32'($urandom_range(0, len)), payload(len));
        1: f = seg_frame(c, AckPsh, base + 32'($urandom_range(1, 50)), payload(len));
        2: f = seg_frame(c, AckPsh, base - 32'(len) - 32'($urandom_range(0, 3)), payload(len));
        3: f = seg_frame(c, Ack, base + 32'($urandom_range(0, 1)), payload(0));
        4: f = seg_frame(c, Rst, base + 32'($urandom_range(0, 1)), payload(0));
        5: f = seg_frame(c, AckPsh, base, payload(len));
        6: begin
          f = seg_frame(c, AckPsh, base - 32'($urandom_range(0, 8)), payload(len));
          f.bad_tcp_sum = 1;
        end
        7: begin
          f = seg_frame(c, AckPsh, base, payload(len));
          case ($urandom_range(
              3
          ))
            0: f.mac_err = 1;
            1: f.bad_ip_sum = 1;
            2: f.short_frame = 1;
            default: f.wrong_port = 1;
          endcase
        end
        8: f = seg_frame(c, FinAck | AckPsh, base, payload(len));
        default: begin
          f = seg_frame(c, AckPsh, base, payload(len));
          f.pad = 60 + len + $urandom_range(0, 40) + 60;
        end
      endcase
      if (f.flags[FlagRst] && rcv[c] == f.seq && mst[c] != StClosed) begin
        send(f);
        drain();
        open_conn(c, 0, 0);
      end else if (mst[c] == StClosed) begin
        open_conn(c, 0, 0);
      end else begin
        send(f);
      end
      if ($urandom_range(7) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
    end
    drain();

    // back pressure and gaps
    ready_pct = 50;
    gap_pct   = 20;
    drain();
    for (int c = 0; c < 5; c++) begin
      st[c]  = StEstablished;
      mst[c] = StEstablished;
    end
    for (int i = 0; i < 60; i++) begin
      int c;
      c = $urandom_range(4);
      send(seg_frame(c, AckPsh, rcv[c], payload($urandom_range(1, 200))));
    end
    drain();

    // the FIFO filled exactly, then a segment that does not fit
    ready_pct = 100;
    gap_pct = 0;
    hold_ready = 1;
    repeat (4) @(posedge clk);
    fifo_used = 0;
    for (int i = 0; i < 4; i++) send(seg_frame(1, AckPsh, rcv[1], payload(512)));
    send(seg_frame(2, AckPsh, rcv[2], payload(1)));
    send(seg_frame(2, AckPsh, rcv[2], payload(9)));
    repeat (20) @(posedge clk);
    hold_ready = 0;
    drain();
    send(seg_frame(2, AckPsh, rcv[2], payload(9)));
    drain();

    // a reset in mid-delivery and a packet after it
    hold_ready = 1;
    send(seg_frame(3, AckPsh, rcv[3], payload(100)));
    repeat (5) @(posedge clk);
    st[3]  = StClosed;
    mst[3] = StClosed;
    do_reset();
    seg_exp.delete();
    last_end.delete();
    hold_ready = 0;
    open_conn(3, 0, 1);
    send(seg_frame(3, AckPsh, rcv[3], payload(40)));
    drain();

    foreach (cnt_exp[k]) begin
      if (!cnt_got.exists(k) || cnt_got[k] != cnt_exp[k]) begin
        fail($sformatf(
             "counter %s %0d, expected %0d", k, cnt_got.exists(k) ? cnt_got[k] : 0, cnt_exp[k]));
      end
    end
    if (seg_exp.size() != 0 || pkt_exp.size() != 0) begin
      fail($sformatf("%0d summaries and %0d packets missing", seg_exp.size(), pkt_exp.size()));
    end
    if (errors != 0) $fatal(1, "btw_tcp_rx_tb: %0d errors", errors);
    $display("btw_tcp_rx_tb: passed, %0d summaries and %0d packets checked, counters %p",
             segs_checked, pkts_checked, cnt_exp);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "btw_tcp_rx_tb: timeout");
  end

endmodule
