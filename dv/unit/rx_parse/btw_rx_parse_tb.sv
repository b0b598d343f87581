module btw_rx_parse_tb;
  import btw_pkg::*;
  import btw_rx_parse_tb_pkg::*;

  localparam int RandomFrames = 3000;
  localparam longint Timeout = 2_000_000;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic             [           63:0]       s_tdata = '0;
  logic             [            7:0]       s_tkeep = '0;
  logic                                     s_tvalid = 1'b0;
  logic                                     s_tlast = 1'b0;
  logic                                     s_tuser = 1'b0;
  logic                                     s_tready;
  btw_rx_line_cfg_t                         cfg = '0;
  logic             [NumSessions-1:0][31:0] session_id = '0;
  logic                                     init_busy = 1'b0;
  logic             [ RxCounters-1:0]       cnt_inc;

  btw_rec_if tokens ();

  btw_rx_parse #(
      .Line(LineA)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_tdata   (s_tdata),
      .s_tkeep   (s_tkeep),
      .s_tvalid  (s_tvalid),
      .s_tlast   (s_tlast),
      .s_tuser   (s_tuser),
      .s_tready  (s_tready),
      .cfg       (cfg),
      .session_id(session_id),
      .init_busy (init_busy),
      .rec       (tokens),
      .cnt_inc   (cnt_inc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // cycle n starts at the nth rising edge, and tready follows the reset sampled there
  longint cycle;
  logic   ready_expected;

  initial begin
    cycle = 0;
    ready_expected = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ready_expected <= rst_n;
  end

  rx_scoreboard board = new();
  rx_model model = new(board);
  rx_item items[$];
  rx_item current;
  rx_config driven_cfg;
  rx_config test_cfg;
  bit checking = 1'b0;
  int wait_cycles = 0;
  int beat_number = 0;
  int reset_left = 0;
  int ready_checks = 0;
  int intent_seen[RxCounters];

  function automatic void drive_cfg(rx_config c, bit init);
    driven_cfg = c;
    cfg = c.as_port();
    session_id = c.sid_port();
    init_busy = init;
  endfunction

  function automatic void scramble_inputs();
    rx_config c = new();
    c.scatter();
    drive_cfg(c, 1'($urandom_range(1, 0)));
  endfunction

  function automatic void start_reset(int cycles);
    rst_n = 1'b0;
    reset_left = cycles;
    model.reset();
    board.cancel_from(cycle + 1);
    checking = 1'b1;
  endfunction

  function automatic void present_beat();
    rx_frame f = current.frame;
    logic [63:0] word;
    logic [7:0] keep;
    bit last;
    if (beat_number == 0) drive_cfg(f.cfg, f.init);
    else if (f.scramble) scramble_inputs();
    if (f.reset_beat == beat_number) start_reset(f.reset_cycles);
    f.beat(beat_number, word, keep);
    last = beat_number == f.beats() - 1;
    s_tvalid = 1'b1;
    s_tdata = word;
    s_tkeep = keep;
    s_tlast = last;
    s_tuser = last ? f.user : 1'($urandom_range(1, 0));
    if (ready_expected && rst_n) begin
      model.beat(cycle, word, keep, last, last && f.user, driven_cfg, init_busy);
    end else if (rst_n && last) begin
      model.boundary_seen();
    end
    beat_number++;
    if (last) current = null;
    else wait_cycles = beat_number < f.bubble.size() ? f.bubble[beat_number] : 0;
  endfunction

  // one cycle of the line, driven half a clock before the edge that samples it
  function automatic void step();
    if (checking) begin
      board.check(cycle, tokens.rec_valid, tokens.rec, tokens.vrd_valid, tokens.vrd, cnt_inc);
      if (s_tready !== ready_expected) begin
        board.error($sformatf("cycle %0d: tready %b, expected %b", cycle, s_tready, ready_expected
                    ));
      end else if (!ready_expected) begin
        ready_checks++;
      end
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end
    s_tvalid = 1'b0;
    s_tlast  = 1'b0;
    s_tkeep  = 8'($urandom());
    s_tdata  = random64();
    forever begin
      if (current == null) begin
        if (items.size() == 0) return;
        current = items.pop_front();
        beat_number = 0;
        wait_cycles = current.kind == ITEM_FRAME ? current.frame.gap : current.cycles;
      end
      case (current.kind)
        ITEM_RESET: begin
          start_reset(current.cycles);
          current = null;
        end
        ITEM_IDLE: begin
          if (wait_cycles == 0) begin
            current = null;
          end else begin
            wait_cycles--;
            return;
          end
        end
        default: begin
          if (wait_cycles > 0) begin
            wait_cycles--;
            if (current.frame.scramble) scramble_inputs();
          end else begin
            present_beat();
          end
          return;
        end
      endcase
    end
  endfunction

  always @(negedge clk) begin
    step();
    if (rst_n && !s_tvalid) model.boundary_seen();
  end

  // test helpers
  function automatic rx_frame make(fault_e fault = FAULT_NONE);
    rx_frame f = new(test_cfg);
    if (fault != FAULT_NONE) f.add_fault(fault);
    return f;
  endfunction

  // the frame must show what it was built for, judged by the model alone
  function automatic void confirm(rx_frame f);
    btw_rx_cnt_e outcome = frame_outcome(f.data, f.cfg, f.user, f.init);
    btw_rx_cnt_e intent = f.intent();
    if (outcome != intent) begin
      board.error($sformatf("frame built for %s shows %s", intent.name(), outcome.name()));
    end else begin
      board.pass();
      intent_seen[intent]++;
    end
  endfunction

  function automatic void send(rx_frame f, bit confirm_intent = 1'b1);
    rx_item item = new(ITEM_FRAME, f);
    f.build();
    if (confirm_intent) confirm(f);
    items.push_back(item);
  endfunction

  function automatic void idle(int cycles);
    rx_item item = new(ITEM_IDLE, null, cycles);
    items.push_back(item);
  endfunction

  function automatic void reset_line(int cycles);
    rx_item item = new(ITEM_RESET, null, cycles);
    items.push_back(item);
  endfunction

  task automatic drain(string name);
    longint limit = cycle + 100_000;
    while ((items.size() != 0 || current != null) && cycle < limit) @(posedge clk);
    repeat (8) @(posedge clk);
    if (board.pending() != 0)
      board.error($sformatf("%s: %0d expectations left", name, board.pending()));
    $display("%s done at cycle %0d: %0d passed, %0d failed", name, cycle, board.passed,
             board.failed);
  endtask

  function automatic void new_config();
    test_cfg = new();
    test_cfg.scatter();
  endfunction

  // tests
  task automatic test_good_frames();
    for (int v = 0; v < 2; v++) begin
      for (int n = 1; n <= MaxRecords; n++) begin
        rx_frame f = make();
        f.vlan = v[0];
        f.checksum_off = 0;
        f.set_records(n);
        send(f);
      end
    end
    drain("good frames");
  endtask

  task automatic test_header_faults();
    for (int v = 0; v < 2; v++) begin
      for (int k = FAULT_ETH_TYPE; k < FAULT_KINDS; k++) begin
        rx_frame f = make();
        f.vlan = v[0];
        f.add_fault(fault_e'(k));
        send(f);
        send(make());
      end
    end
    drain("single faults");
  endtask

  task automatic test_fault_order();
    fault_e pairs[$] = '{
        FAULT_ETH_TYPE,
        FAULT_IP_CHECKSUM,
        FAULT_INNER_TYPE,
        FAULT_PROTOCOL,
        FAULT_VERSION,
        FAULT_IP_CHECKSUM,
        FAULT_PROTOCOL,
        FAULT_ADDRESS,
        FAULT_MORE_FRAGMENTS,
        FAULT_SESSION,
        FAULT_IP_CHECKSUM,
        FAULT_PORT,
        FAULT_IP_CHECKSUM,
        FAULT_COUNT_HIGH,
        FAULT_ADDRESS,
        FAULT_SESSION,
        FAULT_ZERO_PORT,
        FAULT_UDP_LENGTH,
        FAULT_PORT,
        FAULT_IP_LENGTH,
        FAULT_SESSION,
        FAULT_COUNT_ZERO,
        FAULT_ETH_TYPE,
        FAULT_MAC_ERROR,
        FAULT_IP_CHECKSUM,
        FAULT_PADDED,
        FAULT_SESSION,
        FAULT_UDP_CHECKSUM,
        FAULT_MAC_ERROR,
        FAULT_CUT,
        FAULT_MAC_ERROR,
        FAULT_UDP_CHECKSUM,
        FAULT_PADDED,
        FAULT_UDP_CHECKSUM,
        FAULT_UDP_CHECKSUM,
        FAULT_CUT,
        FAULT_INIT,
        FAULT_ETH_TYPE,
        FAULT_INIT,
        FAULT_MAC_ERROR
    };
    for (int i = 0; i < pairs.size(); i += 2) begin
      for (int v = 0; v < 2; v++) begin
        rx_frame f = make();
        f.vlan = v[0];
        f.add_fault(pairs[i]);
        f.add_fault(pairs[i+1]);
        send(f);
      end
    end
    drain("fault order");
  endtask

  // every length from one byte to past the end, for both header layouts
  task automatic test_lengths();
    for (int v = 0; v < 2; v++) begin
      for (int records = 1; records <= 3; records += 2) begin
        rx_frame base = make();
        int full;
        base.vlan = v[0];
        base.set_records(records);
        full = base.full_length();
        for (int len = 1; len <= full + 9; len++) begin
          rx_frame f = make();
          f.vlan = v[0];
          f.set_records(records);
          f.checksum_off = 0;
          if (len < full) f.cut = len;
          else f.pad = len - full;
          send(f, 1'b0);
        end
      end
    end
    for (int i = 0; i < 4; i++) begin
      rx_frame f = make(FAULT_PADDED);
      f.pad = 400 + 300 * i;
      send(f);
    end
    send(make());
    drain("lengths");
  endtask

  task automatic test_tiny_frames();
    for (int i = 0; i < 40; i++) begin
      rx_frame f = make();
      f.cut = $urandom_range(16, 1);
      f.gap = $urandom_range(3, 0) == 0 ? 1 : 0;
      send(f, 1'b0);
    end
    send(make());
    drain("tiny frames");
  endtask

  task automatic test_init();
    for (int i = 0; i < 12; i++) begin
      rx_frame f = make(i % 3 == 0 ? FAULT_NONE : FAULT_INIT);
      if (i % 4 == 1) f.add_fault(FAULT_IP_CHECKSUM);
      send(f);
    end
    drain("init busy");
  endtask

  // slots sampled at the frame start, lowest of several matches, zero ports skipped
  task automatic test_config();
    for (int i = 0; i < 60; i++) begin
      rx_frame f;
      if (i % 10 == 0) new_config();
      f = make();
      f.scramble = 1'b1;
      f.gap = $urandom_range(2, 0);
      send(f);
    end
    for (int i = 0; i < 16; i++) begin
      rx_frame f;
      new_config();
      test_cfg.ip_addr[7]  = test_cfg.ip_addr[2];
      test_cfg.udp_port[7] = test_cfg.udp_port[2];
      test_cfg.udp_port[2] = (i % 2 == 0) ? 16'h0000 : test_cfg.udp_port[2];
      if (test_cfg.udp_port[7] == 0) test_cfg.udp_port[7] = 16'h1234;
      f = make();
      f.dst_addr = test_cfg.ip_addr[7];
      f.dst_port = test_cfg.udp_port[7];
      f.slot = test_cfg.lowest_match(f.dst_addr, f.dst_port);
      f.session = test_cfg.sid[f.slot];
      send(f);
    end
    drain("configuration");
  endtask

  task automatic test_bubbles();
    for (int i = 0; i < 80; i++) begin
      rx_frame f = make(
          ($urandom_range(3, 0) == 0) ? fault_e'($urandom_range(FAULT_KINDS - 1, 1)) : FAULT_NONE
      );
      for (int k = 0; k < 48; k++)
      f.bubble.push_back($urandom_range(2, 0) == 0 ? $urandom_range(3, 1) : 0);
      f.gap = $urandom_range(2, 0);
      send(f);
    end
    drain("bubbles");
  endtask

  // resets cut frames at every stage, and the line then waits for a frame boundary
  task automatic test_resets();
    int cut_beats[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13, 20, 30, 35};
    foreach (cut_beats[i]) begin
      for (int length = 1; length <= 5; length += 2) begin
        rx_frame f = make();
        f.set_records(MaxRecords);
        f.reset_beat   = cut_beats[i];
        f.reset_cycles = length;
        send(f);
        send(make());
        send(make());
      end
    end
    for (int offset = 0; offset <= 5; offset++) begin
      idle(3);
      reset_line(4);
      idle(offset);
      send(make());
      send(make());
      send(make());
    end
    for (int i = 0; i < 6; i++) begin
      reset_line(2);
      send(make(FAULT_SHORT));
      send(make());
    end
    drain("resets");
  endtask

  task automatic test_random();
    for (int i = 0; i < RandomFrames; i++) begin
      rx_frame f;
      int pick = $urandom_range(99, 0);
      if ($urandom_range(199, 0) == 0) new_config();
      f = make();
      if (pick < 40) f.add_fault(fault_e'($urandom_range(FAULT_KINDS - 1, 1)));
      if (pick < 4) f.add_fault(fault_e'($urandom_range(FAULT_KINDS - 1, 1)));
      f.gap = ($urandom_range(9, 0) == 0) ? $urandom_range(4, 1) : 0;
      if ($urandom_range(19, 0) == 0) begin
        for (int k = 0; k < 48; k++) f.bubble.push_back($urandom_range(3, 0) == 0 ? 1 : 0);
      end
      f.scramble = $urandom_range(9, 0) == 0;
      if ($urandom_range(299, 0) == 0) begin
        f.reset_beat   = $urandom_range(f.full_length() / 8, 0);
        f.reset_cycles = $urandom_range(4, 1);
      end
      // a cut frame with a second fault shows whichever comes first, so only the model decides
      send(f, f.reset_beat < 0 && (f.cut < 0 || f.faults.size() < 2));
    end
    drain("random");
  endtask

  initial begin
    new_config();
    drive_cfg(test_cfg, 1'b0);
    reset_line(5);
    test_good_frames();
    test_header_faults();
    test_fault_order();
    test_lengths();
    test_tiny_frames();
    test_init();
    test_config();
    test_bubbles();
    test_resets();
    test_random();

    // every outcome must have been built and seen on the counters
    for (int i = 0; i < RxCounters; i++) begin
      if (board.outcomes[i] == 0) board.error($sformatf("counter %0d never strobed", i));
      else board.pass();
      if (i != CNT_RX_RECORDS && intent_seen[i] == 0)
        board.error($sformatf("no frame built for counter %0d", i));
    end
    if (ready_checks == 0) board.error("tready never checked in reset");
    else board.pass();

    $display("%0d passed, %0d failed", board.passed, board.failed);
    if (board.failed != 0 || board.passed == 0) $fatal(1, "rx_parse unit test failed");
    $finish;
  end

  initial begin
    wait (cycle >= Timeout);
    $display("%0d passed, %0d failed", board.passed, board.failed + 1);
    $fatal(1, "rx_parse unit test timed out");
  end

endmodule
