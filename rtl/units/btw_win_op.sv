module btw_win_op
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  btw_win_op_t                                      op,
    input  logic            [ SlotWidth-1:0]                 slot,
    input  logic            [  OffWidth-1:0]                 advance_fwd,
    input  btw_win_ses_t                                     ses,
    input  logic            [WindowSize-1:0]                 row,
    input  btw_win_frame_t  [  NumLines-1:0]                 frame,
    input  logic            [  NumLines-1:0][WindowSize-1:0] pend_mask,
    input  logic            [WindowSize-1:0]                 lost_range,
    output btw_win_ses_t                                     ses_next,
    output logic            [WindowSize-1:0]                 row_next,
    output logic                                             row_write,
    output btw_win_frame_t  [  NumLines-1:0]                 frame_next,
    output logic            [  NumLines-1:0][WindowSize-1:0] pend_mask_next,
    output logic                                             timer_restart,
    output logic            [  OffWidth-1:0]                 advance,
    output btw_win_result_t                                  result
);

  logic                                              line;
  logic                                              other;
  logic         [      IdxWidth-1:0]                 base_idx;
  logic         [      OffWidth-1:0]                 committed_off;
  logic         [      OffWidth-1:0]                 top_off;
  logic         [      OffWidth-1:0]                 timer_mark_off;
  logic         [      NumLines-1:0]                 tracks;
  logic         [      NumLines-1:0][  OffWidth-1:0] frame_mark_off;
  logic         [      NumLines-1:0][MaxRecords-1:0] above_committed;
  logic         [    MaxRecords-1:0]                 below_own_mark;

  // record
  logic signed  [        OffWidth:0]                 rec_off_fwd;
  logic                                              rec_below;
  logic                                              rec_beyond;
  logic         [      OffWidth-1:0]                 rec_off;
  logic         [      OffWidth-1:0]                 rec_end;
  logic         [      IdxWidth-1:0]                 rec_idx;
  logic         [PendCountWidth-1:0]                 rec_slot_in_frame;

  // verdict
  logic                                              vrd_active;
  logic         [PendCountWidth-1:0]                 own_above;
  logic         [PendCountWidth-1:0]                 own_below;
  logic         [PendCountWidth-1:0]                 other_between;
  logic         [      OffWidth-1:0]                 top_after_fail_end;

  // declaration and commit point advance
  logic                                              lost_valid;
  logic         [    WindowSize-1:0]                 marked_row;
  logic         [      NumLines-1:0]                 exclude;
  logic         [    WindowSize-1:0]                 committed_row;
  logic                                              free_found;
  logic         [      IdxWidth-1:0]                 free_index;
  logic         [      IdxWidth-1:0]                 free_distance;
  logic         [    WindowSize-1:0]                 free_run;
  logic                                              advancing;
  logic         [    WindowSize-1:0]                 run;
  logic         [      SeqWidth-1:0]                 advanced_point;

  // lowest unseen number
  logic         [    WindowSize-1:0]                 seen_row;
  logic                                              unseen_found;
  logic         [      IdxWidth-1:0]                 unseen_index;

  // events
  logic                                              was_gap;
  logic                                              now_gap;
  logic                                              gap_quiet;
  btw_win_evt_t                                      primary_event;
  logic                                              primary_valid;

  assign line = op.line;
  assign other = !op.line;
  assign base_idx = ses.commit_point[IdxWidth-1:0];

  // marks counted from the commit point, which may pass the timer's mark
  assign committed_off = span(ses.committed_end, ses.commit_point[OffWidth-1:0]);
  assign top_off = span(ses.top_end, ses.commit_point[OffWidth-1:0]);
  assign timer_mark_off = span(
      ses.timer_mark_end, ses.commit_point[OffWidth-1:0]
  ) > OffWidth'(WindowSize) ? '0 : span(
      ses.timer_mark_end, ses.commit_point[OffWidth-1:0]
  );

  // pending numbers against the committed mark and the line's own mark. Both
  // lie within half the position range, so the sign of the difference tells.
  always_comb begin
    for (int x = 0; x < NumLines; x++) begin
      tracks[x] = frame[x].open && frame[x].slot == slot;
      frame_mark_off[x] = frame[x].count != '0 ?
          span(frame[x].mark_end, ses.commit_point[OffWidth-1:0]) : '0;
      for (int k = 0; k < MaxRecords; k++) begin
        logic [OffWidth-1:0] from_committed;
        from_committed = frame[x].pos[k] - ses.committed_end;
        above_committed[x][k] = PendCountWidth'(k) < frame[x].count && !from_committed[IdxWidth];
      end
    end
    for (int k = 0; k < MaxRecords; k++) begin
      logic [OffWidth-1:0] from_own_mark;
      from_own_mark = frame[other].pos[k] - frame[line].mark_end;
      below_own_mark[k] = from_own_mark[IdxWidth];
    end
  end

  // record against the commit point, after the advance the previous op made
  assign rec_off_fwd = $signed({1'b0, op.offset.off}) - $signed({1'b0, advance_fwd});
  assign rec_below = op.offset.below || rec_off_fwd < 0;
  assign rec_beyond = op.offset.distant || rec_off_fwd >= $signed((OffWidth + 1)'(WindowSize));
  assign rec_off = {1'b0, rec_off_fwd[IdxWidth-1:0]};
  assign rec_end = op.rec.seq[OffWidth-1:0] + 1'b1;
  assign rec_idx = op.rec.seq[IdxWidth-1:0];
  assign rec_slot_in_frame = frame[line].open ? frame[line].count : '0;

  // numbers of the frame above the committed mark, and of the other line
  // between that mark and this frame's own
  always_comb begin
    own_above = '0;
    other_between = '0;
    for (int k = 0; k < MaxRecords; k++) begin
      own_above = own_above + PendCountWidth'(above_committed[line][k]);
      other_between = other_between +
          PendCountWidth'(tracks[other] && above_committed[other][k] && below_own_mark[k]);
    end
  end

  assign own_below = frame[line].count - own_above;
  assign vrd_active = tracks[line] && ses.enabled;
  assign top_after_fail_end = tracks[other] && frame_mark_off[other] > committed_off ?
      frame[other].mark_end : ses.committed_end;

  // declared numbers count as seen, and pending numbers stop the advance
  assign lost_valid = op.op == MRG_LOST && ses.enabled && ses.timer_run && ses.timer_count == '0;
  assign marked_row = op.op == MRG_LOST ? row | lost_range : row;

  always_comb begin
    committed_row = marked_row;
    for (int x = 0; x < NumLines; x++) begin
      exclude[x] = tracks[x] && !(op.op == MRG_VRD && x == int'(line));
      if (exclude[x]) committed_row = committed_row & ~pend_mask[x];
    end
  end

  btw_win_ffs u_free (
      .bits    (~committed_row),
      .start   (base_idx),
      .found   (free_found),
      .index   (free_index),
      .distance(free_distance),
      .run     (free_run)
  );

  // the new commit point is the first slot not committed, and passing slot
  // 511 carries into the upper bits
  assign advancing = lost_valid || (op.op == MRG_VRD && op.vrd == VRD_OK && vrd_active);
  assign run = advancing ? free_run : '0;
  assign advanced_point[IdxWidth-1:0] = free_found ? free_index : base_idx;
  assign advanced_point[SeqWidth-1:IdxWidth] = !free_found || free_index < base_idx ?
      ses.commit_point[SeqWidth-1:IdxWidth] + 1'b1 : ses.commit_point[SeqWidth-1:IdxWidth];

  always_comb begin
    advance = '0;
    if (advancing) advance = free_found ? OffWidth'(free_distance) : OffWidth'(WindowSize);
  end

  assign seen_row = op.op == MRG_VRD && tracks[line] ? row & ~pend_mask[line] : row;

  // only the slot of the lowest unseen number is wanted
  /* verilator lint_off PINCONNECTEMPTY */
  btw_win_ffs u_unseen (
      .bits    (~seen_row),
      .start   (base_idx),
      .found   (unseen_found),
      .index   (unseen_index),
      .distance(),
      .run     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // state changes
  always_comb begin
    ses_next = ses;
    row_next = row;
    row_write = 1'b0;
    frame_next = frame;
    pend_mask_next = pend_mask;
    timer_restart = 1'b0;
    primary_valid = 1'b0;
    primary_event = '0;
    result = '0;
    result.slot = slot;

    unique case (op.op)
      MRG_REC: begin
        if (!frame[line].open) begin
          frame_next[line].open = 1'b1;
          frame_next[line].slot = op.rec.slot;
          frame_next[line].count = '0;
          frame_next[line].beyond = 1'b0;
          pend_mask_next[line] = '0;
        end
        if (!ses.enabled) begin
          result.disabled = 1'b1;
        end else if (rec_below || (!rec_beyond && row[rec_idx])) begin
          result.duplicate = 1'b1;
        end else if (rec_beyond) begin
          if (!frame_next[line].beyond) begin
            frame_next[line].beyond = 1'b1;
            frame_next[line].beyond_seq = op.rec.seq;
          end
        end else begin
          result.accept = 1'b1;
          row_next[rec_idx] = 1'b1;
          row_write = 1'b1;
          frame_next[line].pos[rec_slot_in_frame[PendCountWidth-2:0]] = op.rec.seq[OffWidth-1:0];
          frame_next[line].count = rec_slot_in_frame + 1'b1;
          pend_mask_next[line][rec_idx] = 1'b1;
          if (rec_off >= frame_mark_off[line]) begin
            frame_next[line].mark_end = rec_end;
          end
          if (rec_off < top_off) begin
            ses_next.holes = ses.holes - 1'b1;
          end else begin
            ses_next.holes   = ses.holes + (rec_off - top_off);
            ses_next.top_end = rec_end;
          end
          if (rec_off < committed_off) ses_next.holes_committed = ses.holes_committed - 1'b1;
          if (ses.timer_run && rec_off < timer_mark_off) begin
            ses_next.holes_marked = ses.holes_marked - 1'b1;
          end
        end
      end

      MRG_VRD: begin
        result.verdict = 1'b1;
        result.verdict_good = op.vrd == VRD_OK;
        frame_next[line].open = 1'b0;
        frame_next[line].count = '0;
        frame_next[line].beyond = 1'b0;
        pend_mask_next[line] = '0;
        if (vrd_active && op.vrd == VRD_OK) begin
          row_next = row & ~run;
          row_write = 1'b1;
          ses_next.commit_point = advanced_point;
          if (frame_mark_off[line] > committed_off) begin
            ses_next.committed_end = frame[line].mark_end;
            ses_next.holes_committed = ses.holes_committed + frame[line].mark_end -
                ses.committed_end - OffWidth'(own_above) - OffWidth'(other_between);
          end
          if (frame[line].beyond && !ses.stale) begin
            ses_next.stale = 1'b1;
            result.stale_set = 1'b1;
            primary_valid = 1'b1;
            primary_event.kind = EVT_STALE;
            primary_event.base = frame[line].beyond_seq;
          end
        end else if (vrd_active) begin
          row_next = row & ~pend_mask[line];
          row_write = 1'b1;
          ses_next.top_end = top_after_fail_end;
          ses_next.holes = ses.holes - (ses.top_end - top_after_fail_end) +
              OffWidth'(frame[line].count);
          ses_next.holes_committed = ses.holes_committed + OffWidth'(own_below);
          timer_restart = own_below != '0;
        end
      end

      MRG_SES: begin
        ses_next = '0;
        ses_next.enabled = op.ses_kind != SES_DISABLE;
        ses_next.commit_point = op.ses_kind == SES_DISABLE ? ses.commit_point : op.rec.seq;
        ses_next.committed_end = ses_next.commit_point[OffWidth-1:0];
        ses_next.top_end = ses_next.commit_point[OffWidth-1:0];
        row_next = '0;
        row_write = 1'b1;
        for (int x = 0; x < NumLines; x++) begin
          if (tracks[x]) begin
            frame_next[x].count = '0;
            frame_next[x].beyond = 1'b0;
            pend_mask_next[x] = '0;
          end
        end
      end

      MRG_LOST: begin
        if (lost_valid) begin
          row_next = marked_row & ~run;
          row_write = 1'b1;
          ses_next.commit_point = advanced_point;
          ses_next.holes = ses.holes - ses.holes_marked;
          ses_next.holes_committed = ses.holes_committed - ses.holes_marked;
          ses_next.holes_marked = '0;
          timer_restart = 1'b1;
          if (ses.holes_marked != '0) begin
            result.lost = 1'b1;
            primary_valid = 1'b1;
            primary_event.kind = EVT_LOST;
            primary_event.base = ses.commit_point;
            primary_event.in_bitmap = 1'b1;
            primary_event.found = unseen_found;
            primary_event.index = unseen_index;
            primary_event.count = ses.holes_marked;
          end
        end
      end

      MRG_NONE: ;
    endcase

    // gap events, after a loss or stale event of the same op, and none for
    // a session command or a stale session
    was_gap = ses.enabled && ses.holes != '0;
    now_gap = ses_next.enabled && ses_next.holes != '0;
    gap_quiet = op.op == MRG_SES || ses.stale || ses_next.stale;
    primary_event.slot = slot;
    result.events[0] = primary_event;
    result.events[1] = '0;
    result.events[1].slot = slot;
    result.event_valid = {1'b0, primary_valid};
    if (!gap_quiet && now_gap && !was_gap) begin
      result.events[1].kind = EVT_GAP_OPEN;
      result.events[1].base = ses.commit_point;
      result.events[1].in_bitmap = 1'b1;
      result.events[1].found = unseen_found;
      result.events[1].index = unseen_index;
      result.event_valid[1] = 1'b1;
    end else if (!gap_quiet && was_gap && !now_gap) begin
      // a declaration moves the commit point to the first slot not committed
      result.events[1].kind = EVT_GAP_CLOSE;
      result.events[1].base = ses.commit_point;
      result.events[1].in_bitmap = op.op == MRG_LOST;
      result.events[1].found = free_found;
      result.events[1].index = free_index;
      result.event_valid[1] = 1'b1;
    end
  end

endmodule
