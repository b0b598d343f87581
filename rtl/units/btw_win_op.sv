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
    input  btw_win_park_t   [  NumLines-1:0]                 park,
    input  logic            [  NumLines-1:0][WindowSize-1:0] park_mask,
    input  logic            [  NumLines-1:0][WindowSize-1:0] open_mask,
    output btw_win_ses_t                                     ses_next,
    output logic            [WindowSize-1:0]                 row_next,
    output logic                                             row_write,
    output btw_win_frame_t  [  NumLines-1:0]                 frame_next,
    output logic            [  NumLines-1:0][WindowSize-1:0] pend_mask_next,
    output btw_win_park_t   [  NumLines-1:0]                 park_next,
    output logic            [  NumLines-1:0][WindowSize-1:0] park_mask_next,
    output logic            [  NumLines-1:0][WindowSize-1:0] open_mask_next,
    output btw_win_copy_t                                    park_index,
    output btw_win_copies_t                                  replay,
    output btw_win_copies_t                                  replay_open,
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
  logic         [PendCountWidth-1:0]                 own_pend_count;

  // record
  logic signed  [        OffWidth:0]                 rec_off_fwd;
  logic                                              rec_below;
  logic                                              rec_beyond;
  logic         [      OffWidth-1:0]                 rec_off;
  logic         [      OffWidth-1:0]                 rec_end;
  logic         [      IdxWidth-1:0]                 rec_idx;
  logic         [PendCountWidth-1:0]                 rec_slot_in_frame;
  logic                                              pending_own;
  logic                                              pending_other;
  logic                                              parked_own;
  logic         [      NumLines-1:0]                 pend_bit;
  logic         [      NumLines-1:0]                 park_bit;
  logic                                              park_record;
  logic         [   ParkPerLine-1:0]                 park_free;
  logic                                              park_room;

  // parked copies of the other line
  logic         [   ParkPerLine-1:0]                 copies_open;
  logic         [   ParkPerLine-1:0]                 copies_passed;
  logic         [   ParkPerLine-1:0]                 own_open;
  logic         [   ParkPerLine-1:0]                 own_passed;
  logic         [      OffWidth-1:0]                 copies_open_off;
  logic         [      OffWidth-1:0]                 copies_passed_off;
  logic         [      OffWidth-1:0]                 other_mark_off;
  logic                                              raise_committed;
  logic                                              raise_other_mark;
  logic         [      OffWidth-1:0]                 fail_committed_end;
  logic         [      OffWidth-1:0]                 fail_other_mark_end;
  logic         [PendCountWidth-1:0]                 copies_count;
  logic         [PendCountWidth-1:0]                 copies_below;
  logic         [  PendCountWidth:0]                 copies_between;
  logic         [      OffWidth-1:0]                 own_passed_top_end;
  logic                                              replaying;

  // verdict
  logic                                              vrd_active;
  logic         [PendCountWidth-1:0]                 own_above;
  logic         [PendCountWidth-1:0]                 own_below;
  logic         [PendCountWidth-1:0]                 other_between;
  logic         [      OffWidth-1:0]                 top_after_fail_off;
  logic         [      OffWidth-1:0]                 top_after_fail_end;
  logic         [      OffWidth-1:0]                 fail_holes_base;
  logic         [      OffWidth-1:0]                 fail_committed_base;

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
      frame_mark_off[x] = frame[x].pend != '0 ?
          span(frame[x].mark_end, ses.commit_point[OffWidth-1:0]) : '0;
      for (int k = 0; k < MaxRecords; k++) begin
        logic [OffWidth-1:0] from_committed;
        from_committed = frame[x].pos[k] - ses.committed_end;
        above_committed[x][k] = frame[x].pend[k] && !from_committed[IdxWidth];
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

  // a number pending on the other line is parked on this one, unless this
  // line already holds a copy. A copy parked on the other line means the
  // number is pending on this line, which makes it a duplicate anyway.
  for (genvar x = 0; x < NumLines; x++) begin : g_bit
    assign pend_bit[x] = pend_mask[x][rec_idx];
    assign park_bit[x] = park_mask[x][rec_idx];
  end

  assign pending_own = frame[line].open && pend_bit[line];
  assign pending_other = tracks[other] && pend_bit[other];
  assign parked_own = tracks[other] && park_bit[line];
  assign park_free = ~(park[line].valid | park[line].busy);
  assign park_room = park_free != '0;
  assign park_record = !rec_below && pending_other && !pending_own && !parked_own && park_room;

  always_comb begin
    park_index = '0;
    for (int e = ParkPerLine - 1; e >= 0; e--) begin
      if (park_free[e]) park_index = ParkIdxWidth'(e);
    end
  end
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

  assign own_pend_count = ones(frame[line].pend);
  assign own_below = own_pend_count - own_above;
  assign vrd_active = tracks[line] && ses.enabled;

  // After a failed verdict the copies parked on the other line are replayed.
  // Those whose own frame passed commit and may raise the committed mark, and
  // the others join the other line's open frame and may raise its mark.
  assign copies_open = park[other].valid & park[other].open;
  assign copies_passed = park[other].valid & ~park[other].open;
  assign own_open = park[line].valid & park[line].open;
  assign own_passed = park[line].valid & ~park[line].open;
  assign copies_open_off = copies_open != '0 ? span(
      park[other].open_top_end, ses.commit_point[OffWidth-1:0]
  ) : '0;
  assign copies_passed_off = copies_passed != '0 ? span(
      park[other].passed_top_end, ses.commit_point[OffWidth-1:0]
  ) : '0;
  assign other_mark_off = tracks[other] ? frame_mark_off[other] : '0;

  assign raise_committed = copies_passed_off > committed_off;
  assign fail_committed_end = raise_committed ? park[other].passed_top_end : ses.committed_end;
  assign raise_other_mark = copies_open_off > other_mark_off;
  assign fail_other_mark_end = raise_other_mark ? park[other].open_top_end : frame[other].mark_end;

  // the highest of the four marks, compared in pairs so that one compare
  // stands before the select
  always_comb begin
    logic [3:0][OffWidth-1:0] offs;
    logic [3:0][OffWidth-1:0] ends;
    logic [3:0]               wins;
    offs = {copies_open_off, other_mark_off, copies_passed_off, committed_off};
    ends = {
      park[other].open_top_end, frame[other].mark_end, park[other].passed_top_end, ses.committed_end
    };
    for (int i = 0; i < 4; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j < i && offs[j] >= offs[i]) wins[i] = 1'b0;
        if (j > i && offs[j] > offs[i]) wins[i] = 1'b0;
      end
    end
    top_after_fail_off = '0;
    top_after_fail_end = '0;
    for (int i = 0; i < 4; i++) begin
      if (wins[i]) begin
        top_after_fail_off = top_after_fail_off | offs[i];
        top_after_fail_end = top_after_fail_end | ends[i];
      end
    end
  end

  // the sums of a failed verdict, without the raised marks, which are added last
  assign fail_holes_base = ses.holes - top_off + OffWidth'(own_pend_count) -
      OffWidth'(copies_count);
  assign fail_committed_base = ses.holes_committed + OffWidth'(own_below) -
      OffWidth'(copies_below) - committed_off;

  // copies below the committed mark, and copies and pending numbers of the
  // other line between that mark and the raised one
  always_comb begin
    copies_count   = ones(park[other].valid);
    copies_below   = '0;
    copies_between = '0;
    for (int e = 0; e < ParkPerLine; e++) begin
      logic [OffWidth-1:0] from_committed;
      logic [OffWidth-1:0] from_raised;
      from_committed = park[other].off[e] - ses.committed_end;
      from_raised = park[other].off[e] - park[other].passed_top_end;
      copies_below = copies_below +
          PendCountWidth'(park[other].valid[e] && from_committed[IdxWidth]);
      copies_between = copies_between + (PendCountWidth + 1)'(park[other].valid[e] &&
          !from_committed[IdxWidth] && from_raised[IdxWidth]);
    end
    for (int k = 0; k < MaxRecords; k++) begin
      logic [OffWidth-1:0] from_raised;
      from_raised = frame[other].pos[k] - park[other].passed_top_end;
      copies_between = copies_between + (PendCountWidth + 1)'(tracks[other] &&
          above_committed[other][k] && from_raised[IdxWidth]);
    end
  end

  assign replaying = op.op == MRG_VRD && op.vrd != VRD_OK && vrd_active;

  // the line's own open copies pass with a good verdict
  assign own_passed_top_end = own_passed != '0 && span(
      park[line].passed_top_end, ses.commit_point[OffWidth-1:0]
  ) > span(
      park[line].open_top_end, ses.commit_point[OffWidth-1:0]
  ) ? park[line].passed_top_end : park[line].open_top_end;

  // declared numbers count as seen, and pending numbers stop the advance
  assign lost_valid = op.op == MRG_LOST && ses.enabled && ses.timer_run && ses.timer_count == '0;
  assign marked_row = op.op == MRG_LOST ? row | lost_range : row;

  always_comb begin
    committed_row = marked_row;
    for (int x = 0; x < NumLines; x++) begin
      exclude[x] = tracks[x] && !(op.op == MRG_VRD && op.vrd == VRD_OK && x == int'(line));
      if (exclude[x]) begin
        if (replaying && x == int'(line)) begin
          committed_row = committed_row & ~(pend_mask[x] & ~(park_mask[other] & ~open_mask[other]));
        end else begin
          committed_row = committed_row & ~pend_mask[x];
        end
      end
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
  assign advancing = lost_valid || (op.op == MRG_VRD && op.vrd == VRD_OK && vrd_active) ||
      (replaying && copies_passed != '0);
  assign run = advancing ? free_run : '0;
  assign advanced_point[IdxWidth-1:0] = free_found ? free_index : base_idx;
  assign advanced_point[SeqWidth-1:IdxWidth] = !free_found || free_index < base_idx ?
      ses.commit_point[SeqWidth-1:IdxWidth] + 1'b1 : ses.commit_point[SeqWidth-1:IdxWidth];

  always_comb begin
    advance = '0;
    if (advancing) advance = free_found ? OffWidth'(free_distance) : OffWidth'(WindowSize);
  end

  assign seen_row = op.op == MRG_VRD && tracks[line] ?
      row & ~(pend_mask[line] & ~park_mask[other]) : row;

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
    park_next = park;
    park_mask_next = park_mask;
    open_mask_next = open_mask;
    replay = '0;
    replay_open = '0;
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
          frame_next[line].pend = '0;
          frame_next[line].beyond = 1'b0;
          pend_mask_next[line] = '0;
          park_mask_next[other] = '0;
          open_mask_next[other] = '0;
        end
        if (!ses.enabled) begin
          result.disabled = 1'b1;
        end else if (rec_below || (!rec_beyond && row[rec_idx])) begin
          result.duplicate = !park_record;
          result.park = park_record;
          if (park_record) begin
            frame_next[line].pos[rec_slot_in_frame[PendCountWidth-2:0]] = op.rec.seq[OffWidth-1:0];
            frame_next[line].count = rec_slot_in_frame + 1'b1;
            park_next[line].valid[park_index] = 1'b1;
            park_next[line].open[park_index] = 1'b1;
            park_next[line].off[park_index] = op.rec.seq[OffWidth-1:0];
            park_next[line].pos[park_index] = rec_slot_in_frame[PendCountWidth-2:0];
            if (own_open == '0 || rec_off >= span(
                    park[line].open_top_end, ses.commit_point[OffWidth-1:0]
                )) begin
              park_next[line].open_top_end = rec_end;
            end
            park_mask_next[line][rec_idx] = 1'b1;
            open_mask_next[line][rec_idx] = 1'b1;
          end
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
          frame_next[line].pend[rec_slot_in_frame[PendCountWidth-2:0]] = 1'b1;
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
        frame_next[line].pend = '0;
        frame_next[line].beyond = 1'b0;
        pend_mask_next[line] = '0;

        // the other line's copies of this frame's numbers are dropped or
        // replayed, and this line's own open copies pass or are dropped
        park_next[other].valid = '0;
        park_next[other].open = '0;
        park_mask_next[other] = '0;
        open_mask_next[other] = '0;
        park_next[line].open = '0;
        open_mask_next[line] = '0;
        if (op.vrd == VRD_OK) begin
          park_next[line].passed_top_end = own_open != '0 ? own_passed_top_end :
              park[line].passed_top_end;
        end else begin
          park_next[line].valid = own_passed;
          park_mask_next[line]  = park_mask[line] & ~open_mask[line];
        end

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
          row_next  = row & ~(pend_mask[line] & ~park_mask[other]) & ~run;
          row_write = 1'b1;
          if (advancing) ses_next.commit_point = advanced_point;
          ses_next.committed_end = fail_committed_end;
          ses_next.top_end = top_after_fail_end;
          ses_next.holes = fail_holes_base + top_after_fail_off;
          ses_next.holes_committed = raise_committed ?
              fail_committed_base + copies_passed_off - OffWidth'(copies_between) :
              fail_committed_base + committed_off;
          timer_restart = own_below != copies_below;

          // replays of open copies are pending on the other line's frame
          replay = park[other].valid;
          replay_open = copies_open;
          pend_mask_next[other] = pend_mask[other] | open_mask[other];
          frame_next[other].mark_end = fail_other_mark_end;
          for (int e = 0; e < ParkPerLine; e++) begin
            if (copies_open[e]) frame_next[other].pend[park[other].pos[e]] = 1'b1;
          end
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
            frame_next[x].pend = '0;
            frame_next[x].beyond = 1'b0;
            pend_mask_next[x] = '0;
          end
          if (tracks[NumLines-1-x]) begin
            park_next[x].valid = '0;
            park_next[x].open  = '0;
            park_mask_next[x]  = '0;
            open_mask_next[x]  = '0;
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
