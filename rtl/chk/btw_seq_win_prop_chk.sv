module btw_seq_win_prop_chk
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              fill_valid,
    // verilator lint_off UNUSEDSIGNAL
    // whole structs, of which a few fields are read
    input btw_win_item_t                                     fill_item,
    input btw_win_op_t                                       op,
    input btw_win_result_t                                   result,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                              gap_inhibit,
    input btw_win_copies_t                                   replay,
    input btw_win_copies_t                                   replay_open,
    input btw_win_ses_t    [NumSessions-1:0]                 ses,
    input logic            [NumSessions-1:0][WindowSize-1:0] rows,
    input btw_win_frame_t  [   NumLines-1:0]                 frame,
    input logic            [   NumLines-1:0]                 rec_valid,
    input logic            [   NumLines-1:0]                 vrd_valid,
    input logic            [   NumLines-1:0]                 head_valid,
    input logic            [   NumLines-1:0]                 pop
);

  // a line queue's head enters the merge slot within this many cycles
  localparam int QueueBound = 1;

  localparam int CountWidth = 16;

  typedef logic [SlotWidth+SeqWidth+CountWidth-1:0] number_key_t;

  logic                                   out_ride;
  logic                                   out_live;
  logic                                   out_fill;
  logic [   NumLines-1:0]                 out_verdict;
  logic [   NumLines-1:0]                 out_pending_replay;
  logic [   NumLines-1:0]                 decided;
  logic [   NumLines-1:0][CountWidth-1:0] replays_decided;
  logic [   NumLines-1:0][CountWidth-1:0] verdicts_decided;
  logic [   NumLines-1:0][CountWidth-1:0] verdicts_out;
  logic [   NumLines-1:0][CountWidth-1:0] verdicts_out_now;
  logic [   NumLines-1:0][CountWidth-1:0] replays_owed;
  logic [   NumLines-1:0][CountWidth-1:0] replays_out;
  logic [   NumLines-1:0][CountWidth-1:0] replays_due;
  logic [   NumLines-1:0]                 snap_empty;
  logic [NumSessions-1:0][CountWidth-1:0] epoch;
  logic [   NumLines-1:0][CountWidth-1:0] fails_decided;
  logic [   NumLines-1:0][CountWidth-1:0] fails_out;
  logic [   NumLines-1:0]                 out_fail;
  logic                                   reapplied;
  logic [  SlotWidth-1:0]                 reapplied_slot;
  logic [   SeqWidth-1:0]                 reapplied_seq;
  logic                                   window_known;
  logic                                   reason;
  logic [   NumLines-1:0][           2:0] waited;

  // output items
  assign out_ride = fill_valid && fill_item.kind == WIN_FILL && fill_item.verdict_valid;
  assign out_fill = fill_valid && fill_item.kind == WIN_FILL;
  assign out_live = out_fill && !fill_item.replay;

  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      out_verdict[line] = fill_valid && (fill_item.kind != WIN_FILL && fill_item.line == 1'(line)
          || out_ride && fill_item.verdict_line == 1'(line));
      out_pending_replay[line] = out_fill && fill_item.replay && fill_item.pending
          && fill_item.line == 1'(line);
      decided[line] = result.verdict && op.line == 1'(line);
      replays_decided[line] = '0;
      if (op.line != 1'(line)) begin
        for (int e = 0; e < ParkPerLine; e++) begin
          replays_decided[line] += CountWidth'(replay_open[e]);
        end
      end
      out_fail[line] = out_verdict[line] && (fill_item.kind == WIN_ROLLBACK
          || out_ride && !fill_item.verdict_good);
      verdicts_out_now[line] = verdicts_out[line] +
          CountWidth'(out_ride && fill_item.verdict_line == 1'(line));
    end
  end

  // verdicts and pending replays per line, as decided and as sent
  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        verdicts_decided[line] <= '0;
        verdicts_out[line] <= '0;
        replays_owed[line] <= '0;
        replays_out[line] <= '0;
        fails_decided[line] <= '0;
        fails_out[line] <= '0;
      end else begin
        fails_decided[line] <= fails_decided[line] +
            CountWidth'(decided[line] && !result.verdict_good);
        fails_out[line] <= fails_out[line] + CountWidth'(out_fail[line]);
        verdicts_decided[line] <= verdicts_decided[line] + CountWidth'(decided[line]);
        verdicts_out[line] <= verdicts_out[line] + CountWidth'(out_verdict[line]);
        replays_owed[line] <= replays_owed[line] + replays_decided[line];
        replays_out[line] <= replays_out[line] + CountWidth'(out_pending_replay[line]);
      end
    end
  end

  // Each decided verdict notes the pending replays of its line decided
  // before it, all of which must be sent ahead of it.
  /* verilator lint_off BLKSEQ */
  logic [CountWidth-1:0] snap[NumLines][$];

  always @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        snap[line].delete();
      end else begin
        if (out_verdict[line] && snap[line].size() != 0) void'(snap[line].pop_front());
        if (decided[line]) snap[line].push_back(replays_owed[line]);
      end
    end
  end

  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      snap_empty[line]  = snap[line].size() == 0;
      replays_due[line] = snap_empty[line] ? '0 : snap[line][0];
    end
  end

  // Applications of every number at the output. A riding verdict is applied
  // ahead of its fill. A pending fill is settled by the next verdict of its
  // line. A session command starts a new epoch for its session, because the
  // window hands the tracking of earlier fills to the positions. A fill is
  // keyed by the epoch of the cycle in which the merge slot decided it,
  // because a live fill leaves 2 cycles later and a replay waits behind
  // earlier items, and either can leave after a later command of its session.
  typedef logic [NumSessions-1:0][CountWidth-1:0] epochs_t;

  // a decided replay, with the line it is sent on
  typedef struct packed {
    logic    line;
    epochs_t epochs;
  } replay_note_t;

  int           applied         [number_key_t];
  int           pending_on      [number_key_t];
  number_key_t  pending         [    NumLines] [$];
  replay_note_t decided_replays [           $];
  epochs_t      epoch_slot;
  epochs_t      epoch_stage;
  epochs_t      fill_epochs;
  number_key_t  fill_key;
  number_key_t  settled_key;
  logic         passes_rollback;
  replay_note_t replay_note;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (op.op == MRG_SES) begin
      epoch[op.rec.slot] <= epoch[op.rec.slot] + 1'b1;
    end
  end

  // epochs of live fills, two cycles behind the merge slot
  always_ff @(posedge clk) begin
    epoch_slot  <= epoch;
    epoch_stage <= epoch_slot;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      applied.delete();
      pending_on.delete();
      for (int line = 0; line < NumLines; line++) pending[line].delete();
      decided_replays.delete();
      reapplied = 1'b0;
    end else begin
      reapplied = 1'b0;

      // replays leave in the order in which failed verdicts decided them
      for (int e = 0; e < ParkPerLine; e++) begin
        if (replay[e]) decided_replays.push_back('{line: !op.line, epochs: epoch});
      end

      for (int line = 0; line < NumLines; line++) begin
        if (out_verdict[line]) begin
          for (int k = 0; k < pending[line].size(); k++) begin
            settled_key = pending[line][k];
            a_pending_applied :
            assert (applied.exists(settled_key) && applied[settled_key] > 0)
            else
              $error(
                  "number %0d of session %0d settled on line %0d with no application counted",
                  settled_key[CountWidth+:SeqWidth],
                  settled_key[CountWidth+SeqWidth+:SlotWidth],
                  line
              );
            if (out_fail[line]) applied[settled_key]--;
            if (pending_on.exists(settled_key) && pending_on[settled_key] == line) begin
              pending_on.delete(settled_key);
            end
            if (applied.exists(settled_key) && applied[settled_key] == 0) begin
              applied.delete(settled_key);
            end
          end
          pending[line].delete();
        end
      end

      // A live fill may pass a failed verdict of the other line that waits
      // behind replays, so a number can be applied again while its earlier
      // application is pending on that line, whose failure is decided but
      // not yet sent. Replays never pass a verdict, and the interlock keeps
      // a line's own fills behind its verdicts, so neither is excused.
      if (out_fill) begin
        fill_epochs = epoch_stage;
        if (fill_item.replay) begin
          // A replay with no decided replay queued means that the checker and
          // the window disagree, so it fails rather than take the live epoch.
          a_replay_decided :
          assert (decided_replays.size() != 0)
          else
            $error(
                "line %0d replay of number %0d of session %0d leaves with no decided replay queued",
                fill_item.line,
                fill_item.seq,
                fill_item.slot
            );
          if (decided_replays.size() != 0) begin
            replay_note = decided_replays.pop_front();
            a_replay_line :
            assert (replay_note.line == fill_item.line)
            else
              $error(
                  "replay of number %0d of session %0d leaves on line %0d, the next decided replay is on line %0d",
                  fill_item.seq,
                  fill_item.slot,
                  fill_item.line,
                  replay_note.line
              );
            fill_epochs = replay_note.epochs;
          end
        end
        fill_key = {fill_item.slot, fill_item.seq, fill_epochs[fill_item.slot]};
        passes_rollback = !fill_item.replay && pending_on.exists(fill_key) &&
            pending_on[fill_key] != int'(fill_item.line) &&
            fails_decided[pending_on[fill_key]] != fails_out[pending_on[fill_key]];
        if (applied.exists(fill_key) && !passes_rollback) begin
          reapplied = 1'b1;
          reapplied_slot = fill_item.slot;
          reapplied_seq = fill_item.seq;
        end
        applied[fill_key] = applied.exists(fill_key) ? applied[fill_key] + 1 : 1;
        if (fill_item.pending) begin
          pending[fill_item.line].push_back(fill_key);
          pending_on[fill_key] = int'(fill_item.line);
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Reasons for the inhibit, from the bitmap and marks. A hole is a number
  // from the commit point E up to the higher of the committed mark and the
  // marks of the session's open frames that is not seen.
  logic [NumSessions-1:0][OffWidth-1:0] point;
  logic [NumSessions-1:0][OffWidth-1:0] top;
  logic [NumSessions-1:0][2*WindowSize-1:0] doubled;
  logic [NumSessions-1:0][WindowSize-1:0] below_top;

  always_comb begin
    reason = 1'b0;
    window_known = 1'b1;
    for (int s = 0; s < NumSessions; s++) begin
      if ($isunknown(ses[s].enabled)) window_known = 1'b0;
      else if (ses[s].enabled && $isunknown(
              {ses[s].stale, ses[s].commit_point, ses[s].committed_end, rows[s]}
          )) begin
        window_known = 1'b0;
      end
      point[s] = ses[s].commit_point[OffWidth-1:0];
      top[s]   = ses[s].committed_end - point[s];
      if (top[s] > OffWidth'(WindowSize)) top[s] = '0;
      for (int line = 0; line < NumLines; line++) begin
        if (frame[line].open && frame[line].slot == SlotWidth'(s) && frame[line].pend != '0
            && frame[line].mark_end - point[s] <= OffWidth'(WindowSize)
            && frame[line].mark_end - point[s] > top[s]) begin
          top[s] = frame[line].mark_end - point[s];
        end
      end
      doubled[s]   = {rows[s], rows[s]} >> point[s][IdxWidth-1:0];
      below_top[s] = top[s][IdxWidth] ? '1 : (WindowSize'(1) << top[s][IdxWidth-1:0]) - 1'b1;
      if (ses[s].enabled && ((~doubled[s][WindowSize-1:0] & below_top[s]) != '0 || ses[s].stale)) begin
        reason = 1'b1;
      end
    end
    for (int line = 0; line < NumLines; line++) begin
      if ($isunknown({frame[line].open, frame[line].beyond})) window_known = 1'b0;
      else if (frame[line].open && $isunknown(
              {frame[line].slot, frame[line].pend, frame[line].mark_end}
          )) begin
        window_known = 1'b0;
      end
      if (frame[line].open && frame[line].beyond) reason = 1'b1;
    end
  end

  // The wait bound holds for tokens spaced as the parser issues them: records
  // 4 or more cycles apart, a verdict after its frame's last record and the
  // next frame's first record 9 or more cycles after the verdict. Unit
  // scenarios that crowd a line more tightly leave the bound unchecked for
  // the following 8 cycles.
  logic [NumLines-1:0][3:0] since_record;
  logic [NumLines-1:0][3:0] since_verdict;
  logic [NumLines-1:0][3:0] crowded;

  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n) begin
        since_record[line] <= '1;
        since_verdict[line] <= '1;
        crowded[line] <= '0;
      end else begin
        if (rec_valid[line]) since_record[line] <= '0;
        else if (since_record[line] != '1) since_record[line] <= since_record[line] + 1'b1;
        if (vrd_valid[line]) since_verdict[line] <= '0;
        else if (since_verdict[line] != '1) since_verdict[line] <= since_verdict[line] + 1'b1;
        if (rec_valid[line] && (vrd_valid[line] || since_record[line] < 4'd3
            || since_verdict[line] < 4'd8)) begin
          crowded[line] <= 4'd8;
        end else if (crowded[line] != '0) begin
          crowded[line] <= crowded[line] - 1'b1;
        end
      end
    end
  end

  // cycles a line queue's head has waited
  always_ff @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (!rst_n || !head_valid[line] || pop[line]) waited[line] <= '0;
      else if (waited[line] != '1) waited[line] <= waited[line] + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // An unknown input would turn an antecedent or a bookkeeping step off
  // without a failure, so every input the checker reads must be known.
  a_known_controls :
  assert property (!$isunknown(
      {fill_valid, op.op, op.line, result.accept, result.verdict, replay, replay_open, gap_inhibit}
  ) && !$isunknown(
      {rec_valid, vrd_valid, head_valid, pop}
  ))
  else $error("window controls unknown");

  a_known_item :
  assert property (fill_valid |-> !$isunknown(
      {
        fill_item.kind,
        fill_item.line,
        fill_item.pending,
        fill_item.replay,
        fill_item.slot,
        fill_item.seq,
        fill_item.verdict_valid,
        fill_item.verdict_good,
        fill_item.verdict_line
      }
  ))
  else $error("window output item unknown");

  a_known_decision :
  assert property (result.verdict |-> !$isunknown(result.verdict_good))
  else $error("line %0d verdict decided with an unknown outcome", op.line);

  a_known_command :
  assert property (op.op == MRG_SES |-> !$isunknown(op.rec.slot))
  else $error("session command with an unknown session");

  a_known_window :
  assert property (window_known)
  else $error("window state unknown in an enabled session or an open frame");

  // a number is applied again only after its application was rolled back
  a_no_reapply :
  assert property (!reapplied)
  else
    $error(
        "number %0d of session %0d applied again before its earlier application was rolled back",
        reapplied_seq,
        reapplied_slot
    );

  // a line's verdict precedes the fills of its next frame
  a_verdict_before_next_frame_a :
  assert property (out_live && fill_item.line == LineA |-> verdicts_out_now[LineA] == $past(
      verdicts_decided[LineA], 2
  ))
  else $error("line 0 fill ahead of a verdict of its line decided before it");

  a_verdict_before_next_frame_b :
  assert property (out_live && fill_item.line == LineB |-> verdicts_out_now[LineB] == $past(
      verdicts_decided[LineB], 2
  ))
  else $error("line 1 fill ahead of a verdict of its line decided before it");

  // a frame's pending replays precede its verdict
  a_replays_before_verdict_a :
  assert property (out_verdict[LineA] |-> !snap_empty[LineA]
      && replays_out[LineA] == replays_due[LineA])
  else $error("line 0 verdict sent undecided or ahead of a replay pending on its frame");

  a_replays_before_verdict_b :
  assert property (out_verdict[LineB] |-> !snap_empty[LineB]
      && replays_out[LineB] == replays_due[LineB])
  else $error("line 1 verdict sent undecided or ahead of a replay pending on its frame");

  // the early release looks two merge slots ahead at most
  a_inhibit_held :
  assert property (!gap_inhibit && reason ##1 reason |=> !reason)
  else $error("inhibit low for more than two cycles while a reason stands");

  a_queue_bound_a :
  assert property (crowded == '0 |-> waited[LineA] <= 3'(QueueBound))
  else $error("line 0 queue head waited %0d cycles", waited[LineA]);

  a_queue_bound_b :
  assert property (crowded == '0 |-> waited[LineB] <= 3'(QueueBound))
  else $error("line 1 queue head waited %0d cycles", waited[LineB]);

endmodule

bind btw_seq_win btw_seq_win_prop_chk u_seq_win_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fill_valid (fill.valid),
    .fill_item  (fill.item),
    .gap_inhibit(gap_inhibit),
    .op         (op),
    .result     (result),
    .replay     (replay),
    .replay_open(replay_open),
    .ses        (u_core.ses_q),
    .rows       (u_core.rows_q),
    .frame      (u_core.frame_q),
    .rec_valid  (rec_valid),
    .vrd_valid  (vrd_valid),
    .head_valid (head_valid),
    .pop        (u_merge.pop)
);
