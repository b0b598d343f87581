module btw_tcp_msg_in
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [DataWidth-1:0] s_msg_tdata,
    input  logic [KeepWidth-1:0] s_msg_tkeep,
    input  logic                 s_msg_tvalid,
    output logic                 s_msg_tready,
    input  logic                 s_msg_tlast,
    input  logic [          1:0] s_msg_tuser,
    input  logic [ConnWidth-1:0] s_msg_tdest,

    output logic                             msg_sts_valid,
    output logic             [ConnWidth-1:0] msg_sts_conn,
    output btw_tcp_outcome_e                 msg_sts_outcome,
    output logic             [ SeqWidth-1:0] msg_sts_seq,
    output logic             [MsgLenWidth:0] msg_sts_length,

    output logic [NumConns-1:0] conn_ready,

    btw_tcp_view_if.msg_in  view,
    btw_tcp_slot_if.writer  slot,
    btw_tcp_bufwr_if.src    bufwr,
    btw_tcp_stop_if.msg_in  stop,
    output btw_tcp_count_t  count
);

  localparam int LengthWidth = MsgLenWidth + 1;
  localparam int BeatBytesWidth = $clog2(KeepWidth + 1);
  localparam int SumWideWidth = SumWidth + 3;
  localparam logic [SeqWidth-1:0] UsedLimit = SeqWidth'(BufConnBytes - BufSpaceNeeded);
  localparam logic [LengthWidth-1:0] LengthSaturate = '1;

  typedef enum logic [1:0] {
    GramIdle,
    GramBody,
    GramHeld,
    GramDiscard
  } gram_state_e;

  // reset sequencing
  logic run;
  logic skip;

  // per-connection state
  logic [NumConns-1:0][SeqWidth-1:0] nxt;
  logic [NumConns-1:0] takes;
  logic [NumConns-1:0][SeqWidth-1:0] used;
  logic [NumConns-1:0] space_ok;
  logic [NumConns-1:0] nxt_moved;
  logic [NumConns-1:0] room_now;
  logic [NumConns-1:0] open_hit;
  logic [NumConns-1:0] stop_hit;
  logic [NumConns-1:0][MsgLenWidth-1:0] limit;

  // message being received or undecided
  gram_state_e state;
  logic [ConnWidth-1:0] msg_conn;
  logic [SlotIdWidth-1:0] msg_slot;
  logic msg_claimed;
  logic msg_writes;
  logic msg_lost;
  logic msg_bad;
  logic msg_long;
  logic msg_held_done;
  logic [SeqWidth-1:0] msg_first_seq;
  logic [SeqWidth-1:0] msg_pos;
  logic [LengthWidth-1:0] msg_length;
  logic [MsgLenWidth-1:0] msg_room;
  logic [SlotIndexWidth-1:0] msg_index;
  logic [SumWidth-1:0] sum_low;
  logic [2:0] sum_high;

  // beat classification
  logic lone_abort_beat;
  logic first_ready;
  logic write_idle;
  logic live;
  logic first;
  logic lone;
  logic start;
  logic data_beat;
  logic abort_end;
  logic data_end;
  logic hold_end;
  logic commit_end;
  logic decision;
  logic held_error;
  logic sts_event;

  // the message as of this beat
  logic [ConnWidth-1:0] cur_conn;
  logic [SlotIdWidth-1:0] cur_slot;
  logic cur_takes;
  logic cur_lost;
  logic cur_claimed;
  logic cur_writes;
  logic [SeqWidth-1:0] cur_pos;
  logic [SeqWidth-1:0] cur_first_seq;
  logic [MsgLenWidth-1:0] cur_room;
  logic [SlotIndexWidth-1:0] cur_index;
  logic [LengthWidth-1:0] cur_length;

  // this beat's bytes
  logic [BeatBytesWidth-1:0] keep_count;
  logic keep_contiguous;
  logic keep_error;
  logic [BeatBytesWidth-1:0] beat_bytes;
  logic [BeatBytesWidth-1:0] write_bytes;
  logic [KeepWidth-1:0][7:0] beat_data;
  logic over;
  logic beat_bad;
  logic beat_long;
  logic [SeqWidth-1:0] next_pos;
  logic [LengthWidth:0] length_sum;
  logic [LengthWidth-1:0] next_length;
  logic [SumWideWidth-1:0] sum_total;

  // outcomes
  logic commit_ok;
  logic hold_ok;
  logic commit_now;
  logic [SeqWidth-1:0] commit_nxt;
  logic decide_at_once;
  logic decide_abort;
  logic spec_kept;
  btw_tcp_outcome_e outcome;

  // stop requests
  logic stop_take;
  logic stop_done;
  logic [ConnWidth-1:0] stop_conn;

  // registered outputs
  logic [SumWidth:0] sum_fold;
  logic sts_valid_q;
  btw_tcp_count_t count_q;

  function automatic btw_tcp_outcome_e outcome_of(input logic conn_fail, input logic bad,
                                                  input logic too_long, input logic aborted);
    if (conn_fail) return MsgRejConn;
    if (bad) return MsgRejGrammar;
    if (too_long) return MsgRejLength;
    if (aborted) return MsgAbort;
    return MsgCommit;
  endfunction

  // no transfer in reset or the cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // beats cut by a reset are skipped up to an idle cycle or a tlast beat, moved or not
  always_ff @(posedge clk) begin
    if (!rst_n) skip <= 1'b1;
    else if (!s_msg_tvalid || s_msg_tlast) skip <= 1'b0;
  end

  // acceptance
  assign stop_take  = stop.valid && stop.ready;
  assign stop.ready = rst_n && run;

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      open_hit[c] = view.open_valid && view.open_conn == ConnWidth'(c);
      stop_hit[c] = stop_take && stop.conn_id == ConnWidth'(c);
      space_ok[c] = used[c] <= UsedLimit;
      room_now[c] = space_ok[c] && !nxt_moved[c];
      limit[c] = view.mss[c] < MssWidth'(MaxMsgBytes) ? view.mss[c][MsgLenWidth-1:0] :
          MsgLenWidth'(MaxMsgBytes);
    end
  end

  // A first beat also waits for the buffer write queue to drain. That bounds
  // the queue and puts every word of a message in the buffer within 5 cycles
  // of its ending beat, before a resend read can ask for it.
  assign lone_abort_beat = s_msg_tlast && s_msg_tuser[0];
  assign first_ready = lone_abort_beat || !takes[s_msg_tdest] ||
      (room_now[s_msg_tdest] && slot.offer && write_idle);
  assign s_msg_tready = rst_n && run && (skip || state != GramIdle || first_ready);
  assign live = s_msg_tvalid && s_msg_tready && !skip;

  // beat classification
  assign first = live && state == GramIdle;
  assign lone = first && lone_abort_beat;
  assign start = first && !lone_abort_beat;
  assign data_beat = start || (live && state == GramBody);
  assign abort_end = data_beat && s_msg_tlast && s_msg_tuser[0];
  assign data_end = data_beat && s_msg_tlast && !s_msg_tuser[0];
  assign hold_end = data_end && s_msg_tuser[1];
  assign commit_end = data_end && !s_msg_tuser[1];
  assign decision = live && state == GramHeld && s_msg_tlast;
  assign held_error = live && state == GramHeld && !s_msg_tlast;
  assign sts_event = commit_end || abort_end || decision || held_error;

  // message context, fresh on a first beat
  assign cur_conn = start ? s_msg_tdest : msg_conn;
  assign cur_slot = start ? slot.offer_slot : msg_slot;
  assign cur_takes = takes[cur_conn];
  assign cur_lost = (!start && msg_lost) || !cur_takes || open_hit[cur_conn];
  assign cur_claimed = start ? cur_takes : msg_claimed;
  assign cur_writes = (start || msg_writes) && cur_takes;
  assign cur_pos = start ? nxt[s_msg_tdest] : msg_pos;
  assign cur_first_seq = start ? nxt[s_msg_tdest] : msg_first_seq;
  assign cur_room = start ? limit[s_msg_tdest] : msg_room;
  assign cur_index = start ? '0 : msg_index;
  assign cur_length = start ? '0 : msg_length;

  // bytes of this beat
  always_comb begin
    keep_count = '0;
    for (int b = 0; b < KeepWidth; b++) keep_count += BeatBytesWidth'(s_msg_tkeep[b]);
  end

  assign keep_contiguous = s_msg_tkeep != '0 && (s_msg_tkeep & (s_msg_tkeep + 1'b1)) == '0;
  assign keep_error = data_beat && !abort_end &&
      (s_msg_tlast ? !keep_contiguous : s_msg_tkeep != '1);
  assign beat_bytes = !data_beat || abort_end ? '0 :
      s_msg_tlast ? keep_count : BeatBytesWidth'(KeepWidth);
  assign over = {{(MsgLenWidth - BeatBytesWidth) {1'b0}}, beat_bytes} > cur_room;
  assign beat_bad = (!start && msg_bad) || keep_error || held_error;
  assign beat_long = (!start && msg_long) || over;
  assign write_bytes = cur_writes && !over ? beat_bytes : '0;
  assign next_pos = cur_pos + SeqWidth'(write_bytes);
  assign length_sum = {1'b0, cur_length} + (LengthWidth + 1)'(beat_bytes);
  assign next_length = length_sum[LengthWidth] ? LengthSaturate : length_sum[LengthWidth-1:0];

  // bytes past tkeep of a last beat are zero in the slot and the sum
  always_comb begin
    for (int b = 0; b < KeepWidth; b++) begin
      beat_data[b] = s_msg_tdata[8*b+:8] & {8{!s_msg_tlast || s_msg_tkeep[b]}};
    end
  end

  // Payload sum in big-endian 16-bit words, kept unfolded as 16 bits plus the
  // carries. The fold is one add at done, which saves a carry chain here.
  always_comb begin
    sum_total = start ? '0 : {3'b000, sum_low} + SumWideWidth'(sum_high);
    for (int w = 0; w < KeepWidth / 2; w++) begin
      sum_total += SumWideWidth'({beat_data[2*w], beat_data[2*w+1]});
    end
  end

  // endings; a stop taken with the ending beat lets the message commit, while
  // one taken with a holding beat drops the slot at once
  assign commit_ok = commit_end && !cur_lost && !beat_bad && !beat_long;
  assign hold_ok = hold_end && !cur_lost && !stop_hit[cur_conn] && !beat_bad && !beat_long;
  assign outcome = outcome_of(
      cur_lost, beat_bad, beat_long, abort_end || held_error || (decision && s_msg_tuser[0])
  );
  assign commit_now = commit_ok || (decision && outcome == MsgCommit);
  assign commit_nxt = decision ? msg_pos : next_pos;
  assign decide_at_once = state == GramHeld && msg_held_done && !live &&
      (stop_hit[msg_conn] || open_hit[msg_conn] || !takes[msg_conn]);
  assign decide_abort = (((decision && outcome != MsgCommit) || held_error) && msg_held_done) ||
      (decide_at_once && !open_hit[msg_conn]);

  // grammar
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GramIdle;
    end else if (live) begin
      case (state)
        GramIdle: begin
          if (start) begin
            if (!s_msg_tlast) state <= GramBody;
            else if (s_msg_tuser[1]) state <= GramHeld;
          end
        end
        GramBody: begin
          if (s_msg_tlast) state <= hold_end ? GramHeld : GramIdle;
        end
        GramHeld: state <= s_msg_tlast ? GramIdle : GramDiscard;
        GramDiscard: begin
          if (s_msg_tlast) state <= GramIdle;
        end
        default:  state <= GramIdle;
      endcase
    end
  end

  // message state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_lost      <= 1'b0;
      msg_writes    <= 1'b0;
      msg_held_done <= 1'b0;
    end else begin
      if (start) begin
        msg_lost <= !takes[s_msg_tdest] || stop_hit[s_msg_tdest] || open_hit[s_msg_tdest];
      end else begin
        msg_lost <= msg_lost || !takes[msg_conn] || stop_hit[msg_conn] || open_hit[msg_conn];
      end

      if (data_beat) msg_writes <= cur_writes && !over;
      else if (!takes[msg_conn]) msg_writes <= 1'b0;

      if (hold_ok) msg_held_done <= 1'b1;
      else if (decision || held_error || decide_at_once) msg_held_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      msg_conn      <= s_msg_tdest;
      msg_slot      <= slot.offer_slot;
      msg_claimed   <= takes[s_msg_tdest];
      msg_first_seq <= nxt[s_msg_tdest];
    end
    if (data_beat) begin
      msg_bad    <= beat_bad;
      msg_long   <= beat_long;
      msg_pos    <= next_pos;
      msg_length <= next_length;
      msg_room   <= over ? '0 : cur_room - MsgLenWidth'(beat_bytes);
      msg_index  <= cur_index + 1'b1;
      sum_low    <= sum_total[SumWidth-1:0];
      sum_high   <= sum_total[SumWideWidth-1:SumWidth];
    end
  end

  // per-connection state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nxt       <= '0;
      takes     <= '0;
      used      <= '0;
      nxt_moved <= '0;
    end else begin
      for (int c = 0; c < NumConns; c++) begin
        if (open_hit[c]) nxt[c] <= view.cfg[c].iss + 1'b1;
        else if (commit_now && cur_conn == ConnWidth'(c)) nxt[c] <= commit_nxt;

        if (stop_hit[c] || open_hit[c]) takes[c] <= 1'b0;
        else if (view.estab_valid && view.estab_conn == ConnWidth'(c)) takes[c] <= 1'b1;

        // The room check lags NXT by a cycle, so a first beat waits out the
        // cycle after NXT moves rather than trust a stale result.
        used[c] <= nxt[c] - view.una[c];
        nxt_moved[c] <= open_hit[c] || (commit_now && cur_conn == ConnWidth'(c));
      end
    end
  end

  // send buffer words
  btw_tcp_msg_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (write_bytes != '0),
      .beat_first   (start),
      .beat_end     (commit_ok || hold_ok),
      .beat_commit  (commit_ok),
      .beat_conn    (cur_conn),
      .beat_offset  (cur_pos[BufOffsetWidth-1:0]),
      .beat_bytes   (write_bytes),
      .beat_data    (beat_data),
      .decide_commit(decision && outcome == MsgCommit),
      .decide_conn  (msg_conn),
      .idle         (write_idle),
      .bufwr        (bufwr)
  );

  // payload slot
  assign slot.claim = start && takes[s_msg_tdest];
  assign slot.claim_kind = SlotMessage;
  assign slot.claim_conn = s_msg_tdest;
  assign slot.claim_seq = nxt[s_msg_tdest];
  assign slot.claim_length = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.wr_valid <= 1'b0;
      slot.done     <= 1'b0;
      slot.decide   <= 1'b0;
      slot.drop     <= 1'b0;
      spec_kept     <= 1'b0;
    end else begin
      slot.wr_valid <= write_bytes != '0;
      slot.done <= commit_ok || hold_ok;
      slot.decide <= ((decision || held_error) && msg_held_done) || decide_at_once;
      spec_kept <= decide_abort;
      slot.drop <= cur_claimed && (abort_end || (data_end && !commit_ok && !hold_ok));
    end
  end

  always_ff @(posedge clk) begin
    slot.wr_slot <= cur_slot;
    slot.wr_index <= cur_index;
    slot.wr_data <= beat_data;
    slot.done_slot <= cur_slot;
    slot.done_length <= next_length[MsgLenWidth-1:0];
    slot.done_held <= hold_end;
    slot.decide_slot <= msg_slot;
    slot.decide_commit <= decision && outcome == MsgCommit;
    slot.drop_slot <= cur_slot;
  end

  assign sum_fold = {1'b0, sum_low} + (SumWidth + 1)'(sum_high);
  assign slot.done_sum = sum_fold[SumWidth-1:0] + SumWidth'(sum_fold[SumWidth]);

  // stop answers carry NXT after any commit of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) stop_done <= 1'b0;
    else stop_done <= stop_take;
    if (stop_take) stop_conn <= stop.conn_id;
  end

  assign stop.done = stop_done;
  assign stop.done_conn = stop_conn;
  assign stop.done_nxt = nxt[stop_conn];

  // state views
  assign view.nxt = nxt;
  assign view.takes = takes;

  // An aborted held message stays in SPEC until its decide reaches the
  // transmit unit, so SPEC and SCH roll back on the same edge.
  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      view.spec[c] = nxt[c];
      if ((state == GramBody || state == GramHeld) && msg_conn == ConnWidth'(c) && !msg_lost) begin
        view.spec[c] = msg_pos;
      end
      if (spec_kept && msg_conn == ConnWidth'(c)) view.spec[c] = msg_pos;
    end
  end

  // status
  always_ff @(posedge clk) begin
    if (!rst_n) sts_valid_q <= 1'b0;
    else sts_valid_q <= sts_event;
    msg_sts_conn <= cur_conn;
    msg_sts_outcome <= outcome;
    msg_sts_seq <= outcome == MsgCommit ? cur_first_seq : nxt[cur_conn];
    msg_sts_length <= next_length;
  end

  // outputs from registers are held low through the first reset cycle too
  assign msg_sts_valid = rst_n && sts_valid_q;
  assign conn_ready = rst_n ? takes & space_ok : '0;

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= '0;
      count_q.msg_commit <= sts_event && outcome == MsgCommit;
      count_q.msg_abort <= sts_event && outcome == MsgAbort;
      count_q.msg_rej_conn <= sts_event && outcome == MsgRejConn;
      count_q.msg_rej_length <= sts_event && outcome == MsgRejLength;
      count_q.msg_grammar <= keep_error || held_error;
      count_q.msg_lone_abort <= lone;
    end
  end

  assign count = count_q;

endmodule
