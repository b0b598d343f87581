module btw_tcp_sndbuf
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    btw_tcp_bufwr_if.sink    bufwr,
    btw_tcp_resend_if.sndbuf resend,
    btw_tcp_slot_if.writer   slot,
    output btw_tcp_count_t   count
);

  localparam int CodeWidth = BufDataBits + $clog2(BufDataBits + $clog2(BufDataBits + 1) + 1) + 1;
  localparam int HalfBits = BufDataBits / 2;
  localparam int LaneWidth = $clog2(KeepWidth);
  localparam int WordLaneWidth = $clog2(BufWordBytes);
  localparam int WordCountWidth = $clog2(MaxMsgBytes / BufWordBytes + 2);
  localparam int BeatCountWidth = $clog2(SlotBeats + 1);
  localparam int BeatPosWidth = BeatCountWidth + 1;
  localparam int ShiftWidth = $clog2(BufWordBytes + 1);
  localparam int PairSumWidth = SumWidth + 2;
  localparam int AccWidth = SumWidth + 8;

  // write and read cycles
  logic port_open;
  logic write_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open   <= 1'b0;
      write_phase <= 1'b0;
    end else begin
      port_open   <= 1'b1;
      write_phase <= !write_phase;
    end
  end

  assign bufwr.ready = write_phase;

  // request
  logic busy;
  logic take;
  logic issue_read;
  logic issue_extra;
  logic fail;
  logic finish;

  assign resend.ready = port_open && !busy && slot.offer;
  assign take = resend.valid && resend.ready;

  function automatic btw_tcp_slot_kind_e slot_kind(input btw_tcp_resend_e kind);
    case (kind)
      ResendNew: return SlotNew;
      ResendProbe: return SlotProbe;
      default: return SlotRetrans;
    endcase
  endfunction

  assign slot.claim = take;
  assign slot.claim_kind = slot_kind(resend.kind);
  assign slot.claim_conn = resend.conn_id;
  assign slot.claim_seq = resend.seq;
  assign slot.claim_length = resend.length;

  // geometry of the request
  logic [WordLaneWidth-1:0] start_lane;
  logic [WordCountWidth-1:0] span_words;
  logic [BeatCountWidth-1:0] span_beats;
  logic [1:0] lead_halves;
  logic [BeatPosWidth-1:0] beats_in_words;
  logic [ShiftWidth-1:0] start_shift;
  logic extra_word;

  assign start_lane = resend.seq[WordLaneWidth-1:0];
  assign span_words = WordCountWidth'(((MsgLenWidth + 1)'(start_lane) +
      (MsgLenWidth + 1)'(resend.length) - 1'b1) >> WordLaneWidth) + 1'b1;
  assign span_beats = BeatCountWidth'((resend.length + (MsgLenWidth)'(KeepWidth - 1)) >> LaneWidth);

  // A beat takes its bytes from two adjacent 8-byte halves, so the last beat
  // can fall one pass after the last word read. That pass reads nothing and
  // feeds zeros.
  assign lead_halves = 2'(start_lane[LaneWidth]) + 2'(start_lane[LaneWidth-1:0] != '0);
  assign beats_in_words = {span_words, 1'b0} - BeatPosWidth'(lead_halves);
  assign extra_word = BeatPosWidth'(span_beats) > beats_in_words;
  assign start_shift = start_lane[LaneWidth-1:0] != '0 ? ShiftWidth'(start_lane[LaneWidth-1:0]) :
      ShiftWidth'(KeepWidth);

  logic [SlotIdWidth-1:0] slot_id;
  logic [ConnWidth-1:0] conn_id;
  logic [MsgLenWidth-1:0] length;
  logic [BufConnAddrWidth-1:0] read_ptr;
  logic [WordCountWidth-1:0] reads_left;
  logic extra_left;
  logic [ShiftWidth-1:0] shift;
  logic [BeatCountWidth-1:0] beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      reads_left <= '0;
      extra_left <= 1'b0;
    end else if (take) begin
      busy       <= 1'b1;
      reads_left <= span_words;
      extra_left <= extra_word;
    end else if (fail) begin
      busy       <= 1'b0;
      reads_left <= '0;
      extra_left <= 1'b0;
    end else begin
      if (finish) busy <= 1'b0;
      if (issue_read) reads_left <= reads_left - 1'b1;
      if (issue_extra) extra_left <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slot_id  <= slot.offer_slot;
      conn_id  <= resend.conn_id;
      length   <= resend.length;
      read_ptr <= resend.seq[BufOffsetWidth-1:WordLaneWidth];
      shift    <= start_shift;
      beats    <= span_beats;
    end else if (issue_read) begin
      read_ptr <= read_ptr + 1'b1;
    end
  end

  // buffer RAM: writes in write cycles, resend reads in the others
  logic ram_en;
  logic [BufAddrWidth-1:0] ram_addr;
  logic [CodeWidth-1:0] write_code;
  logic [CodeWidth-1:0] read_code;

  assign issue_read = busy && !write_phase && reads_left != '0;
  assign issue_extra = busy && !write_phase && reads_left == '0 && extra_left;

  assign ram_en = write_phase ? bufwr.valid : issue_read;
  assign ram_addr = write_phase ? bufwr.addr : {conn_id, read_ptr};

  btw_secded_enc #(
      .DataWidth(BufDataBits)
  ) u_enc (
      .data(bufwr.data),
      .code(write_code)
  );

  btw_ram_sp #(
      .Depth(BufWords),
      .Width(CodeWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .write(write_phase),
      .addr (ram_addr),
      .wdata(write_code),
      .rdata(read_code)
  );

  // read pipeline: the RAM output is decoded in the cycle after the read
  logic read_valid;
  logic read_extra;
  logic [BufDataBits-1:0] fixed_data;
  logic single_err;
  logic double_err;

  always_ff @(posedge clk) begin
    if (!rst_n || fail) begin
      read_valid <= 1'b0;
      read_extra <= 1'b0;
    end else begin
      read_valid <= issue_read || issue_extra;
      read_extra <= issue_extra;
    end
  end

  btw_secded_dec #(
      .DataWidth(BufDataBits)
  ) u_dec (
      .code      (read_code),
      .data      (fixed_data),
      .single_err(single_err),
      .double_err(double_err)
  );

  // Each decoded word stays two cycles, one beat in each. The window holds
  // the upper half of the word before it, so a beat can start in any lane.
  logic pair_valid;
  logic pair_second;
  logic [BufDataBits-1:0] word;
  logic [HalfBits-1:0] prev_half;
  logic word_corr;
  logic word_bad;
  logic signed [BeatPosWidth-1:0] beat_pos;

  always_ff @(posedge clk) begin
    if (!rst_n || fail) begin
      pair_valid  <= 1'b0;
      pair_second <= 1'b0;
      word_corr   <= 1'b0;
      word_bad    <= 1'b0;
    end else if (read_valid) begin
      pair_valid  <= 1'b1;
      pair_second <= 1'b0;
      word_corr   <= single_err && !read_extra;
      word_bad    <= double_err && !read_extra;
    end else begin
      pair_valid  <= pair_valid && !pair_second;
      pair_second <= pair_valid && !pair_second;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      word      <= read_extra ? '0 : fixed_data;
      prev_half <= word[BufDataBits-1:HalfBits];
    end
  end

  always_ff @(posedge clk) begin
    if (take) beat_pos <= -$signed(BeatPosWidth'(lead_halves));
    else if (pair_valid) beat_pos <= beat_pos + 1'b1;
  end

  // beat
  logic [BufDataBits+HalfBits-1:0] window;
  logic [ShiftWidth-1:0] beat_shift;
  logic [DataWidth-1:0] beat_raw;
  logic [DataWidth-1:0] beat;
  logic beat_last;
  logic emit;

  assign window = {word, prev_half};
  assign beat_shift = pair_second ? shift + ShiftWidth'(KeepWidth) : shift;

  always_comb begin
    beat_raw = '0;
    for (int s = 1; s <= BufWordBytes; s++) begin
      if (beat_shift == ShiftWidth'(s)) beat_raw = window[8*s+:DataWidth];
    end
  end

  assign beat_last = beat_pos == BeatPosWidth'(beats) - 1'b1;
  assign emit = pair_valid && !word_bad && beat_pos >= 0 && beat_pos < $signed(
      BeatPosWidth'(beats)
  );

  // bytes past the payload are sent to the slot as zeros and left out of the sum
  always_comb begin
    beat = beat_raw;
    if (beat_last && length[LaneWidth-1:0] != '0) begin
      for (int lane = 0; lane < KeepWidth; lane++) begin
        if (LaneWidth'(lane) >= length[LaneWidth-1:0]) beat[8*lane+:8] = 8'h00;
      end
    end
  end

  assign fail = pair_valid && !pair_second && word_bad;

  // payload sum: big-endian pairs of each beat, then the running total, then
  // the end-around fold
  function automatic logic [PairSumWidth-1:0] beat_sum(input logic [DataWidth-1:0] data);
    logic [PairSumWidth-1:0] total = '0;
    for (int pair = 0; pair < DataWidth / 16; pair++) begin
      total += PairSumWidth'({data[16*pair+:8], data[16*pair+8+:8]});
    end
    return total;
  endfunction

  // slot writes, with the beat's own sum
  logic part_last;
  logic [PairSumWidth-1:0] part_sum;
  logic [AccWidth-1:0] acc;
  logic acc_final;
  logic [SumWidth:0] fold;

  always_ff @(posedge clk) begin
    if (!rst_n || fail) begin
      slot.wr_valid <= 1'b0;
      part_last     <= 1'b0;
      acc_final     <= 1'b0;
    end else begin
      slot.wr_valid <= emit;
      part_last     <= emit && beat_last;
      acc_final     <= slot.wr_valid && part_last;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      slot.wr_slot  <= slot_id;
      slot.wr_index <= SlotIndexWidth'(beat_pos);
      slot.wr_data  <= beat;
      part_sum      <= beat_sum(beat);
    end
  end

  always_ff @(posedge clk) begin
    if (take) acc <= '0;
    else if (slot.wr_valid) acc <= acc + AccWidth'(part_sum);
  end

  assign fold   = (SumWidth + 1)'(acc[SumWidth-1:0]) + (SumWidth + 1)'(acc[AccWidth-1:SumWidth]);
  assign finish = acc_final;

  // done
  always_ff @(posedge clk) begin
    if (!rst_n) slot.done <= 1'b0;
    else slot.done <= acc_final;
  end

  always_ff @(posedge clk) begin
    if (acc_final) begin
      slot.done_slot   <= slot_id;
      slot.done_length <= length;
      slot.done_sum    <= fold[SumWidth-1:0] + SumWidth'(fold[SumWidth]);
    end
  end

  assign slot.done_held = 1'b0;
  assign slot.decide = 1'b0;
  assign slot.decide_slot = '0;
  assign slot.decide_commit = 1'b0;

  // uncorrectable word: the slot is given back and the connection told
  logic corr_pulse;
  logic uncorr_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.drop    <= 1'b0;
      resend.error <= 1'b0;
      corr_pulse   <= 1'b0;
      uncorr_pulse <= 1'b0;
    end else begin
      slot.drop    <= fail;
      resend.error <= fail;
      corr_pulse   <= pair_valid && !pair_second && word_corr;
      uncorr_pulse <= fail;
    end
  end

  always_ff @(posedge clk) begin
    if (fail) begin
      slot.drop_slot    <= slot_id;
      resend.error_conn <= conn_id;
    end
  end

  always_comb begin
    count            = '0;
    count.buf_corr   = corr_pulse;
    count.buf_uncorr = uncorr_pulse;
  end

endmodule
