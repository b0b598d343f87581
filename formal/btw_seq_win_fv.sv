module btw_seq_win_fv
  import btw_pkg::*;
  import btw_win_pkg::*;
#(
    // the group of properties checked, or every group when zero
    parameter int Group = 0,

    // Numbers stay below 256 and the gap timer below 8, so that the proof
    // spends its depth on the window rather than on wide arithmetic. The
    // numbers still wrap the reduced window many times.
    localparam int SlotBits  = $clog2(NumSessions),
    localparam int SeqBits   = 8,
    localparam int TimerBits = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [ NumLines-1:0]               rec_valid,
    input logic          [ NumLines-1:0][SlotBits-1:0] rec_slot,
    input logic          [ NumLines-1:0][ SeqBits-1:0] rec_seq,
    input logic          [ NumLines-1:0]               vrd_valid,
    input logic          [ NumLines-1:0]               vrd_fail,
    input logic                                        ses_valid,
    input btw_ses_kind_e                               ses_kind,
    input logic          [ SlotBits-1:0]               ses_slot,
    input logic          [  SeqBits-1:0]               ses_seq,
    input logic          [TimerBits-1:0]               gap_timer,
    input logic          [ SlotBits-1:0]               watch_slot,
    input logic          [  SeqBits-1:0]               watch_seq
);

  // Spacing of one line's tokens, in cycles. Both token kinds enter 2 cycles
  // after their beat, so these are beat distances: a record every 4 beats of
  // 8 bytes, a verdict from the beat after the last record, and the next
  // frame's first quantity complete at its ninth beat.
  localparam int RecordSpacing = 4;
  localparam int VerdictAfterRecord = 1;
  localparam int RecordAfterVerdict = 9;
  localparam int SpacingWidth = 4;

  // a line queue's head enters the merge slot within this many cycles
  localparam int QueueBound = 1;

  // property groups, proved as separate tasks because each has its own cone
  localparam int GroupApply = 1;
  localparam int GroupOrder = 2;
  localparam int GroupInhibit = 3;
  localparam int GroupQueue = 4;

  localparam int CountWidth = 4;
  localparam int SnapDepth = 8;
  localparam int SnapPtrWidth = $clog2(SnapDepth);

  logic                        gap_inhibit;
  logic [NumSessions-1:0][1:0] session_state;
  logic [WinCounters-1:0]      cnt_inc;

  btw_rec_if rec_a ();
  btw_rec_if rec_b ();
  btw_ses_if ses ();
  btw_lkp_if lkp ();
  btw_win_if fill ();
  btw_evt_if evt ();

  btw_rec_tok_t [NumLines-1:0] rec;
  btw_verdict_e [NumLines-1:0] vrd;
  btw_ses_cmd_t ses_cmd;

  // record fields that only choose a reject reason are fixed
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      rec[line] = '0;
      rec[line].slot = SlotWidth'(rec_slot[line]);
      rec[line].seq = SeqWidth'(rec_seq[line]);
      rec[line].qty_raw = 32'd1;
      vrd[line] = vrd_fail[line] ? VRD_LEN : VRD_OK;
    end
    ses_cmd = '0;
    ses_cmd.kind = ses_kind;
    ses_cmd.slot = SlotWidth'(ses_slot);
    ses_cmd.first_seq = SeqWidth'(ses_seq);
  end

  assign rec_a.rec_valid = rec_valid[LineA];
  assign rec_a.rec = rec[LineA];
  assign rec_a.vrd_valid = vrd_valid[LineA];
  assign rec_a.vrd = vrd[LineA];
  assign rec_b.rec_valid = rec_valid[LineB];
  assign rec_b.rec = rec[LineB];
  assign rec_b.vrd_valid = vrd_valid[LineB];
  assign rec_b.vrd = vrd[LineB];
  assign ses.valid = ses_valid;
  assign ses.cmd = ses_cmd;

  btw_seq_win dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_a        (rec_a),
      .rec_b        (rec_b),
      .ses          (ses),
      .gap_timer    (GapTimerWidth'(gap_timer)),
      .lkp          (lkp),
      .fill         (fill),
      .gap_inhibit  (gap_inhibit),
      .session_state(session_state),
      .evt          (evt),
      .cnt_inc      (cnt_inc)
  );

  // the run starts in reset, and a reset lasts while any check looks back
  logic started = 1'b0;
  logic [2:0] since_reset;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // Line ports, as the parser issues them. A line has at most one open
  // frame, whose records come at least RecordSpacing cycles apart and number
  // at most MaxRecords. Its verdict comes VerdictAfterRecord or more cycles
  // after its last record, never in a record's cycle and never without a
  // record before it. The next frame's first record comes RecordAfterVerdict
  // or more cycles after the verdict.
  logic [NumLines-1:0] frame_open;
  logic [NumLines-1:0][PendCountWidth-1:0] frame_records;
  logic [NumLines-1:0][SpacingWidth-1:0] since_record;
  logic [NumLines-1:0][SpacingWidth-1:0] since_verdict;
  logic [NumLines-1:0][SlotWidth-1:0] frame_slot;

  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        frame_open[line] <= 1'b0;
        frame_records[line] <= '0;
        since_record[line] <= '1;
        since_verdict[line] <= '1;
      end else begin
        if (rec_valid[line]) begin
          frame_open[line] <= 1'b1;
          frame_records[line] <= frame_records[line] + 1'b1;
        end else if (vrd_valid[line]) begin
          frame_open[line] <= 1'b0;
          frame_records[line] <= '0;
        end
        if (rec_valid[line]) frame_slot[line] <= rec[line].slot;
        if (rec_valid[line]) since_record[line] <= '0;
        else if (since_record[line] != '1) since_record[line] <= since_record[line] + 1'b1;
        if (vrd_valid[line]) since_verdict[line] <= '0;
        else if (since_verdict[line] != '1) since_verdict[line] <= since_verdict[line] + 1'b1;
      end
    end
  end

  for (genvar line = 0; line < NumLines; line++) begin : g_port
    assume property (@(posedge clk) !(rec_valid[line] && vrd_valid[line]));
    assume property (@(posedge clk) !vrd_valid[line] || frame_open[line]);
    assume property (@(posedge clk) !vrd_valid[line]
        || since_record[line] >= SpacingWidth'(VerdictAfterRecord - 1));
    assume property (@(posedge clk) !rec_valid[line]
        || since_record[line] >= SpacingWidth'(RecordSpacing - 1));
    assume property (@(posedge clk) !rec_valid[line]
        || since_verdict[line] >= SpacingWidth'(RecordAfterVerdict - 1));
    assume property (@(posedge clk) !rec_valid[line]
        || frame_records[line] < PendCountWidth'(MaxRecords));

    // every record of a frame names the frame's session
    assume property (@(posedge clk) !rec_valid[line] || !frame_open[line]
        || rec[line].slot == frame_slot[line]);
  end

  // A watched session and number, both chosen freely. The watched session
  // gets one command while it is disabled and none afterwards, because a
  // command hands the tracking of earlier fills to the positions alone.
  logic watch_commanded;

  always_ff @(posedge clk) begin
    if (!rst_n) watch_commanded <= 1'b0;
    else if (ses_valid && ses.ready && ses_slot == watch_slot) watch_commanded <= 1'b1;
  end

  assume property (@(posedge clk) !started || watch_slot == $past(watch_slot));
  assume property (@(posedge clk) !started || watch_seq == $past(watch_seq));
  assume property (@(posedge clk) !ses_valid || ses_slot != watch_slot || !watch_commanded);

  // a session command is one of its three kinds
  assume property (@(posedge clk) !ses_valid || ses_kind != btw_ses_kind_e'(2'd3));

  // merge slot and output
  btw_win_item_t out;
  logic out_ride;
  logic [NumLines-1:0] out_verdict;
  logic [NumLines-1:0] out_pending_replay;
  logic out_live;
  logic [NumLines-1:0] decided;
  logic [NumLines-1:0][PendCountWidth:0] replays_decided;

  assign out = fill.item;
  assign out_ride = fill.valid && out.kind == WIN_FILL && out.verdict_valid;
  assign out_live = fill.valid && out.kind == WIN_FILL && !out.replay;

  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      out_verdict[line] = fill.valid && (out.kind != WIN_FILL && out.line == line
          || out_ride && out.verdict_line == line);
      out_pending_replay[line] = fill.valid && out.kind == WIN_FILL && out.replay
          && out.pending && out.line == line;
      decided[line] = dut.result.verdict && dut.op.line == line;
      replays_decided[line] = '0;
      if (dut.op.line != line) begin
        for (int e = 0; e < ParkPerLine; e++) begin
          replays_decided[line] += (PendCountWidth + 1)'(dut.replay_open[e]);
        end
      end
    end
  end

  // Verdicts of each line decided in the merge slot and seen at the output,
  // counted modulo 16, and pending replays of each line likewise.
  logic [NumLines-1:0][CountWidth-1:0] verdicts_decided;
  logic [NumLines-1:0][CountWidth-1:0] verdicts_out;
  logic [NumLines-1:0][CountWidth-1:0] replays_owed;
  logic [NumLines-1:0][CountWidth-1:0] replays_out;

  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        verdicts_decided[line] <= '0;
        verdicts_out[line] <= '0;
        replays_owed[line] <= '0;
        replays_out[line] <= '0;
      end else begin
        verdicts_decided[line] <= verdicts_decided[line] + CountWidth'(decided[line]);
        verdicts_out[line] <= verdicts_out[line] + CountWidth'(out_verdict[line]);
        replays_owed[line] <= replays_owed[line] + CountWidth'(replays_decided[line]);
        replays_out[line] <= replays_out[line] + CountWidth'(out_pending_replay[line]);
      end
    end
  end

  // A live fill leaves 2 cycles after its decision, and by then every
  // verdict of its line decided before it must have left, or ride with it.
  logic [1:0] accept_pipe;
  logic [1:0] accept_line;
  logic [1:0][CountWidth-1:0] accept_verdicts;

  always_ff @(posedge clk) begin
    if (!rst_n) accept_pipe <= '0;
    else accept_pipe <= {accept_pipe[0], dut.result.accept};
    accept_line <= {accept_line[0], dut.op.line};
    accept_verdicts <= {accept_verdicts[0], verdicts_decided[dut.op.line]};
  end

  // Each decided verdict notes how many pending replays of its line were
  // decided before it. Every one of them must leave before that verdict does.
  logic [NumLines-1:0][SnapDepth-1:0][CountWidth-1:0] snap;
  logic [NumLines-1:0][SnapPtrWidth-1:0] snap_head;
  logic [NumLines-1:0][SnapPtrWidth-1:0] snap_tail;
  logic [NumLines-1:0][SnapPtrWidth:0] snap_count;

  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        snap_head[line]  <= '0;
        snap_tail[line]  <= '0;
        snap_count[line] <= '0;
      end else begin
        if (decided[line]) begin
          snap[line][snap_tail[line]] <= replays_owed[line];
          snap_tail[line] <= snap_tail[line] + 1'b1;
        end
        if (out_verdict[line]) snap_head[line] <= snap_head[line] + 1'b1;
        snap_count[line] <= snap_count[line] + (SnapPtrWidth + 1)'(decided[line])
            - (SnapPtrWidth + 1)'(out_verdict[line]);
      end
    end
  end

  for (genvar line = 0; line < NumLines; line++) begin : g_order
    if (Group == 0 || Group == GroupOrder) begin : g_check
      // a verdict leaves only after its decision, and never more than the
      // harness can count are waiting
      assert property (@(posedge clk) !rst_n || !out_verdict[line] || snap_count[line] != '0);
      assert property (@(posedge clk) !rst_n || snap_count[line] <= (SnapPtrWidth + 1)'(SnapDepth));

      // a line's verdict precedes the fills of its next frame
      assert property (@(posedge clk) !rst_n || since_reset < 3'd3
        || !(out_live && out.line == line)
        || accept_pipe[1] && accept_line[1] == line
        && verdicts_out[line] + CountWidth'(out_ride && out.verdict_line == line)
        == accept_verdicts[1]);

      // a frame's pending replays precede its verdict
      assert property (@(posedge clk) !rst_n || !out_verdict[line]
        || replays_out[line] == snap[line][snap_head[line]]);
    end
  end

  // Applications of the watched number at the output. A riding verdict is
  // applied ahead of its fill. A pending fill is settled by the next verdict
  // of its line, which keeps it when good and rolls it back when failed.
  logic watch_applied;
  logic watch_pending;
  logic watch_line;
  logic watch_fill;
  logic settle;
  logic settle_good;
  logic applied_before_fill;

  assign watch_fill = fill.valid && out.kind == WIN_FILL && out.slot == SlotWidth'(watch_slot)
      && out.seq == SeqWidth'(watch_seq);

  always_comb begin
    settle = 1'b0;
    settle_good = 1'b0;
    if (fill.valid && out.kind != WIN_FILL && out.line == watch_line) begin
      settle = 1'b1;
      settle_good = out.kind == WIN_COMMIT;
    end
    if (out_ride && out.verdict_line == watch_line) begin
      settle = 1'b1;
      settle_good = out.verdict_good;
    end
    applied_before_fill = watch_applied && !(watch_pending && settle && !settle_good);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_applied <= 1'b0;
      watch_pending <= 1'b0;
      watch_line    <= 1'b0;
    end else if (watch_fill) begin
      watch_applied <= 1'b1;
      watch_pending <= out.pending;
      watch_line    <= out.line;
    end else if (watch_applied && watch_pending && settle) begin
      watch_applied <= settle_good;
      watch_pending <= 1'b0;
    end
  end

  // no number is applied again before its earlier application is rolled back
  if (Group == 0 || Group == GroupApply) begin : g_apply
    assert property (@(posedge clk) !rst_n || !watch_fill || !applied_before_fill);
  end

  // Reasons for the inhibit, read from the bitmap and marks. A hole is a
  // number from the commit point E up to the higher of the committed mark
  // and the marks of the open frames of the session that is not seen.
  logic [NumSessions-1:0] hole;
  logic reason;

  always_comb begin
    reason = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      logic [OffWidth-1:0] top;
      logic [OffWidth-1:0] mark;
      logic [OffWidth-1:0] point;
      logic [IdxWidth-1:0] index;
      point = dut.u_core.ses_q[s].commit_point[OffWidth-1:0];
      top   = dut.u_core.ses_q[s].committed_end - point;
      if (top > OffWidth'(WindowSize)) top = '0;
      for (int line = 0; line < NumLines; line++) begin
        if (dut.u_core.frame_q[line].open && dut.u_core.frame_q[line].slot == SlotWidth'(s)
            && dut.u_core.frame_q[line].pend != '0) begin
          mark = dut.u_core.frame_q[line].mark_end - point;
          if (mark <= OffWidth'(WindowSize) && mark > top) top = mark;
        end
      end
      hole[s] = 1'b0;
      for (int i = 0; i < WindowSize; i++) begin
        index = point[IdxWidth-1:0] + IdxWidth'(i);
        if (OffWidth'(i) < top && !dut.u_core.rows_q[s][index]) hole[s] = 1'b1;
      end
      if (dut.u_core.ses_q[s].enabled && (hole[s] || dut.u_core.ses_q[s].stale)) reason = 1'b1;
    end
    for (int line = 0; line < NumLines; line++) begin
      if (dut.u_core.frame_q[line].open && dut.u_core.frame_q[line].beyond) reason = 1'b1;
    end
  end

  // The inhibit follows the state after the op in the merge slot, and the
  // early release may lower it while the records in the merge slot now and
  // next will remove the last reason. So a reason may stand in a cycle with
  // the inhibit low only when it is gone one or two cycles later.
  logic [1:0] low_with_reason;

  always_ff @(posedge clk) begin
    if (!rst_n) low_with_reason <= '0;
    else low_with_reason <= {low_with_reason[0], !gap_inhibit && reason};
  end

  if (Group == 0 || Group == GroupInhibit) begin : g_inhibit
    assert property (@(posedge clk) !rst_n || since_reset < 3'd3 || !low_with_reason[1] || !$past(
        reason
    ) || !reason);
  end

  // A token at the head of a line queue waits at most QueueBound cycles
  // before it enters the merge slot, under the port spacing above. A record
  // held by the verdict-order interlock counts as waiting.
  logic [NumLines-1:0][2:0] waited;

  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n || !dut.head_valid[line] || dut.u_merge.pop[line]) waited[line] <= '0;
      else waited[line] <= waited[line] + 1'b1;
    end
  end

  for (genvar line = 0; line < NumLines; line++) begin : g_queue
    if (Group == 0 || Group == GroupQueue) begin : g_check
      assert property (@(posedge clk) !rst_n || waited[line] <= 3'(QueueBound));
    end
  end

  // reachability
  logic watch_rolled_back;

  always_ff @(posedge clk) begin
    if (!rst_n) watch_rolled_back <= 1'b0;
    else if (watch_applied && watch_pending && settle && !settle_good) watch_rolled_back <= 1'b1;
  end

  cover property (@(posedge clk) rst_n && out_pending_replay[LineB]);
  cover property (@(posedge clk) rst_n && watch_fill && watch_rolled_back);
  cover property (@(posedge clk) rst_n && since_reset == 3'd7 && $past(
      gap_inhibit
  ) && !gap_inhibit);

endmodule
