module btw_tcp_sndbuf_tb;
  timeunit 1ns; timeprecision 1ps;

  import btw_tcp_pkg::*;

  localparam int CodeWidth = 137;
  localparam int MacroDepth = 2048;
  localparam int MacroWidth = 39;
  localparam int RandomRequests = 400;
  localparam int ErrorRequests = 200;
  localparam int Timeout = 400;
  localparam int ResendCycleLimit = 72;

  logic clk = 1'b0;
  logic rst_n;

  always #1.28 clk = ~clk;

  btw_tcp_bufwr_if bufwr ();
  btw_tcp_resend_if resend ();
  btw_tcp_slot_if slot ();
  btw_tcp_count_t count;

  btw_tcp_sndbuf u_sndbuf (
      .clk   (clk),
      .rst_n (rst_n),
      .bufwr (bufwr.sink),
      .resend(resend.sndbuf),
      .slot  (slot.writer),
      .count (count)
  );

  // reference copy of the buffer, and bits flipped in each word
  logic [7:0] ref_bytes[BufWords][BufWordBytes];
  int flips[BufWords];
  int errors = 0;
  int checks = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
    if (errors >= 10) $fatal(1, "btw_tcp_sndbuf_tb: FAIL, stopped after %0d errors", errors);
  endtask

  // writer: whole words at random addresses, holding each until ready
  bit writer_on = 1'b0;
  bit request_open = 1'b0;
  int request_first = 0;
  int request_words = 0;
  int request_conn = 0;

  function automatic bit in_request(input int addr);
    int offset;
    if (!request_open || addr / BufConnWords != request_conn) return 1'b0;
    offset = (addr % BufConnWords - request_first + BufConnWords) % BufConnWords;
    return offset < request_words;
  endfunction

  task automatic write_word(input int addr, input bit keep);
    logic [BufDataBits-1:0] data;
    for (int b = 0; b < BufWordBytes; b++) begin
      if (!keep) ref_bytes[addr][b] = 8'($urandom());
      data[8*b+:8] = ref_bytes[addr][b];
    end
    flips[addr] = 0;
    bufwr.valid = 1'b1;
    bufwr.addr  = BufAddrWidth'(addr);
    bufwr.data  = data;
    forever begin
      #0.2;
      if (bufwr.ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    bufwr.valid = 1'b0;
  endtask

  initial begin
    bufwr.valid = 1'b0;
    bufwr.addr  = '0;
    bufwr.data  = '0;
    forever begin
      int addr;
      if (writer_on && $urandom_range(3) != 0) begin
        addr = $urandom_range(BufWords - 1);
        // words under an open request keep their bytes, as the message unit
        // rewrites the word holding NXT with its committed bytes
        write_word(addr, in_request(addr));
      end else begin
        @(negedge clk);
      end
    end
  end

  // bit flips in the macros
  task automatic flip_bit(input int addr, input int code_bit);
    int row = addr / MacroDepth;
    int word = addr % MacroDepth;
    int col = code_bit / MacroWidth;
    int bit_index = code_bit % MacroWidth;
    case (row * 4 + col)
      0: u_sndbuf.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[word][bit_index] ^= 1'b1;
      1: u_sndbuf.u_ram.g_macro.g_row[0].g_col[1].u_macro.mem[word][bit_index] ^= 1'b1;
      2: u_sndbuf.u_ram.g_macro.g_row[0].g_col[2].u_macro.mem[word][bit_index] ^= 1'b1;
      3: u_sndbuf.u_ram.g_macro.g_row[0].g_col[3].u_macro.mem[word][bit_index] ^= 1'b1;
      4: u_sndbuf.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[word][bit_index] ^= 1'b1;
      5: u_sndbuf.u_ram.g_macro.g_row[1].g_col[1].u_macro.mem[word][bit_index] ^= 1'b1;
      6: u_sndbuf.u_ram.g_macro.g_row[1].g_col[2].u_macro.mem[word][bit_index] ^= 1'b1;
      default: u_sndbuf.u_ram.g_macro.g_row[1].g_col[3].u_macro.mem[word][bit_index] ^= 1'b1;
    endcase
    flips[addr]++;
  endtask

  // slot side and counters
  logic [7:0] slot_bytes[MaxMsgBytes];
  bit beat_seen[SlotBeats];
  int beats_seen = 0;
  int ram_reads = 0;
  int corr_seen = 0;
  int uncorr_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (slot.wr_valid) begin
        for (int b = 0; b < 8; b++) slot_bytes[8*slot.wr_index+b] = slot.wr_data[8*b+:8];
        if (beat_seen[slot.wr_index]) fail($sformatf("beat %0d written twice", slot.wr_index));
        beat_seen[slot.wr_index] = 1'b1;
        beats_seen++;
      end
      if (u_sndbuf.ram_en && !u_sndbuf.write_phase) ram_reads++;
      if (count.buf_corr) corr_seen++;
      if (count.buf_uncorr) uncorr_seen++;
    end
  end

  function automatic logic [SumWidth-1:0] ones_sum(input logic [7:0] bytes[MaxMsgBytes],
                                                   input int length);
    int unsigned total = 0;
    for (int i = 0; i < length; i += 2) begin
      total += {bytes[i], i + 1 < length ? bytes[i+1] : 8'h00};
    end
    while (total > 32'hFFFF) total = (total & 32'hFFFF) + (total >> 16);
    return SumWidth'(total);
  endfunction

  // one resend request, checked against the reference copy
  int resend_cycles_max = 0;

  task automatic request(input int conn, input logic [SeqWidth-1:0] seq, input int length,
                         input btw_tcp_resend_e kind, input bit busy_offer, output int cycles);
    logic [7:0] expected[MaxMsgBytes];
    int first_word = int'(seq[BufOffsetWidth-1:4]);
    int lane = int'(seq[3:0]);
    int words = (lane + length - 1) / BufWordBytes + 1;
    int beats = (length + 7) / 8;
    int expect_corr = 0;
    bit expect_drop = 1'b0;
    int cycle = 0;
    int slot_id = $urandom_range(1);
    bit ended = 1'b0;

    // words under the request keep their bytes from here on; a write already
    // under way lands within two cycles
    request_conn  = conn;
    request_first = first_word;
    request_words = words;
    request_open  = 1'b1;
    repeat (2) @(negedge clk);

    for (int w = 0; w < words && !expect_drop; w++) begin
      int addr = conn * BufConnWords + (first_word + w) % BufConnWords;
      if (flips[addr] == 1) expect_corr++;
      if (flips[addr] >= 2) expect_drop = 1'b1;
    end
    for (int i = 0; i < length; i++) begin
      int stream = lane + i;
      int addr = conn * BufConnWords + (first_word + stream / BufWordBytes) % BufConnWords;
      expected[i] = ref_bytes[addr][stream%BufWordBytes];
    end
    foreach (beat_seen[i]) beat_seen[i] = 1'b0;
    beats_seen     = 0;
    corr_seen      = 0;
    uncorr_seen    = 0;

    // present the request, with the slot offered now and then
    resend.valid   = 1'b1;
    resend.kind    = kind;
    resend.conn_id = ConnWidth'(conn);
    resend.seq     = seq;
    resend.length  = MsgLenWidth'(length);
    forever begin
      slot.offer      = busy_offer ? $urandom_range(2) == 0 : 1'b1;
      slot.offer_slot = SlotIdWidth'(slot_id);
      #0.2;
      if (resend.ready) break;
      @(negedge clk);
      cycle++;
      if (cycle == Timeout) begin
        fail("request never taken");
        return;
      end
    end
    cycle = 0;
    if (!slot.claim) fail("no claim at the handshake");
    if (slot.claim_kind != (kind == ResendNew ? SlotNew : kind == ResendProbe ? SlotProbe :
        SlotRetrans) || slot.claim_seq != seq)
      fail("claim does not carry the request");
    ram_reads = 0;
    @(negedge clk);
    resend.valid = 1'b0;
    slot.offer   = 1'b0;

    // wait for done or drop, offering slots the unit must leave alone
    while (!ended && cycle < Timeout) begin
      @(negedge clk);
      cycle++;
      slot.offer = 1'(cycle > 1 && $urandom_range(1) == 1);
      if (slot.done) begin
        ended = 1'b1;
        checks++;
        if (expect_drop) fail("done after an uncorrectable word");
        if (int'(slot.done_slot) != slot_id || int'(slot.done_length) != length)
          fail("done for the wrong slot or length");
        if (beats_seen != beats) fail($sformatf("%0d beats for %0d", beats_seen, beats));
        for (int i = 0; i < beats * 8; i++) begin
          logic [7:0] want = i < length ? expected[i] : 8'h00;
          if (slot_bytes[i] !== want) begin
            fail($sformatf(
                 "conn %0d seq %h length %0d: byte %0d is %h, expected %h",
                 conn,
                 seq,
                 length,
                 i,
                 slot_bytes[i],
                 want
                 ));
            break;
          end
        end
        if (slot.done_sum !== ones_sum(expected, length))
          fail($sformatf("sum %h, expected %h", slot.done_sum, ones_sum(expected, length)));
        if (ram_reads != words) fail($sformatf("%0d words read for %0d", ram_reads, words));
      end
      if (slot.drop) begin
        ended = 1'b1;
        checks++;
        if (!expect_drop) fail("drop without an uncorrectable word");
        if (int'(slot.drop_slot) != slot_id || !resend.error || int'(resend.error_conn) != conn)
          fail("drop for the wrong slot or without the error");
      end
    end
    if (!ended)
      fail($sformatf("request conn %0d seq %h length %0d never ended", conn, seq, length));
    repeat (3) @(negedge clk);
    if (corr_seen != expect_corr)
      fail($sformatf("%0d corrections counted, %0d expected", corr_seen, expect_corr));
    if (uncorr_seen != int'(expect_drop)) fail("uncorrectable count wrong");
    cycles = cycle;
    request_open = 1'b0;
  endtask

  function automatic btw_tcp_resend_e random_kind();
    case ($urandom_range(
        2
    ))
      0: return ResendNew;
      1: return ResendRetrans;
      default: return ResendProbe;
    endcase
  endfunction

  initial begin
    int cycles;
    resend.valid    = 1'b0;
    resend.kind     = ResendNew;
    resend.conn_id  = '0;
    resend.seq      = '0;
    resend.length   = '0;
    slot.offer      = 1'b0;
    slot.offer_slot = '0;
    rst_n           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // every word once
    for (int addr = 0; addr < BufWords; addr++) write_word(addr, 1'b0);

    // random requests under random writes
    writer_on = 1'b1;
    for (int n = 0; n < RandomRequests; n++) begin
      automatic int length = $urandom_range(3) == 0 ? MaxMsgBytes : $urandom_range(1, MaxMsgBytes);
      repeat ($urandom_range(3)) @(negedge clk);
      request($urandom_range(NumConns - 1), $urandom(), length, random_kind(), 1'b1, cycles);
    end
    writer_on = 1'b0;
    repeat (8) @(negedge clk);

    // single and double flips, the writer off so the flips stay
    for (int n = 0; n < ErrorRequests; n++) begin
      automatic int conn = $urandom_range(NumConns - 1);
      automatic logic [SeqWidth-1:0] seq = $urandom();
      automatic int length = $urandom_range(1, MaxMsgBytes);
      automatic int words = (int'(seq[3:0]) + length - 1) / BufWordBytes + 1;
      automatic int first = conn * BufConnWords;
      for (int k = $urandom_range(3); k > 0; k--) begin
        automatic
        int
        addr = first + (int'(seq[BufOffsetWidth-1:4]) + $urandom_range(
            words - 1
        )) % BufConnWords;
        if (flips[addr] == 0) flip_bit(addr, $urandom_range(CodeWidth - 1));
      end
      if ($urandom_range(4) == 0) begin
        automatic
        int
        addr = first + (int'(seq[BufOffsetWidth-1:4]) + $urandom_range(
            words - 1
        )) % BufConnWords;
        automatic int bit_a = $urandom_range(CodeWidth - 1);
        automatic int bit_b = (bit_a + $urandom_range(1, CodeWidth - 1)) % CodeWidth;
        if (flips[addr] == 0) begin
          flip_bit(addr, bit_a);
          flip_bit(addr, bit_b);
        end
      end
      request(conn, seq, length, random_kind(), 1'b0, cycles);
      // rewrite the words so the next requests start clean
      for (int w = 0; w < words; w++) begin
        automatic int addr = first + (int'(seq[BufOffsetWidth-1:4]) + w) % BufConnWords;
        if (flips[addr] != 0) write_word(addr, 1'b1);
      end
    end

    // resend time for a full segment at every start lane
    for (int lane = 0; lane < BufWordBytes; lane++) begin
      request($urandom_range(NumConns - 1), {$urandom_range(1 << 20), 4'(lane)}, MaxMsgBytes,
              ResendRetrans, 1'b0, cycles);
      if (cycles > resend_cycles_max) resend_cycles_max = cycles;
    end
    $display("btw_tcp_sndbuf_tb: 512-byte resend, handshake to done: at most %0d cycles",
             resend_cycles_max);
    if (resend_cycles_max > ResendCycleLimit)
      fail($sformatf("512-byte resend took %0d cycles", resend_cycles_max));

    if (errors == 0 && checks == RandomRequests + ErrorRequests + BufWordBytes)
      $display("btw_tcp_sndbuf_tb: PASS, %0d requests checked", checks);
    else $error("btw_tcp_sndbuf_tb: FAIL, %0d errors, %0d requests checked", errors, checks);
    $finish;
  end

endmodule
