module btw_win_early
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the record's offset in the slot is the merge's
    input  btw_win_op_t                                      op,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                             op_accept,
    input  btw_win_ses_t   [NumSessions-1:0]                 ses_q,
    // verilator lint_off UNUSEDSIGNAL
    // the commit point and the timer of the slot's session are not needed
    input  btw_win_ses_t                                     ses_op,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NumSessions-1:0][WindowSize-1:0] rows,
    input  btw_win_frame_t [   NumLines-1:0]                 frame_q,
    input  btw_win_frame_t [   NumLines-1:0]                 frame_d,
    input  logic           [   NumLines-1:0][WindowSize-1:0] pend_mask_q,
    input  logic           [   NumLines-1:0][WindowSize-1:0] pend_mask_d,
    input  logic           [   NumLines-1:0][WindowSize-1:0] park_mask_q,
    input  logic           [   NumLines-1:0][WindowSize-1:0] park_mask_d,
    input  btw_win_park_t  [   NumLines-1:0]                 park_d,
    input  btw_win_held_t  [   NumLines-1:0]                 held,
    // verilator lint_off UNUSEDSIGNAL
    // a held line's records are not taken by the merge in the next cycle
    input  logic           [   NumLines-1:0]                 record_hold,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                             early
);

  // a held token in the order the merge will take it
  typedef struct packed {
    logic                 valid;
    btw_win_tok_t         tok;
    logic [SlotWidth-1:0] slot;
    logic [IdxWidth-1:0]  index;
  } cand_t;

  logic            [NumSessions-1:0][SeqWidth-1:0] commit_point;
  logic                                            restart;
  logic                                            op_token;
  logic                                            op_rollback;
  logic                                            op_verdict;
  logic            [NumSessions-1:0]               op_touches;
  logic            [NumSessions-1:0]               reason;
  logic                                            beyond_now;

  // merge order of the held tokens
  logic                                            next_line;
  logic                                            other_line;
  logic                                            same_first;
  cand_t                                           next;
  cand_t                                           after;
  btw_win_offset_t                                 next_offset;
  btw_win_offset_t                                 after_offset;
  logic                                            next_unseen_now;
  logic                                            after_unseen_now;
  logic                                            next_unseen;
  logic                                            after_unseen;

  // the session the next op touches, after the slot's op
  logic            [  SlotWidth-1:0]               touched;
  logic                                            touched_enabled;
  logic                                            touched_stale;
  logic            [   OffWidth-1:0]               touched_base;
  logic            [   OffWidth-1:0]               touched_top;
  logic            [   OffWidth-1:0]               touched_committed_end;
  logic                                            touched_one;

  // the next op's record
  logic                                            next_record;
  logic                                            next_fills;
  logic                                            next_alone;

  // the next op's effect on its session
  logic                                            next_far;
  logic                                            next_accept;
  logic                                            next_active;
  logic                                            next_stale;
  logic                                            next_rollback;
  logic            [ParkPerLine-1:0]               copies_open;
  logic            [ParkPerLine-1:0]               copies_passed;
  logic            [   OffWidth-1:0]               committed_off;
  logic                                            other_tracks;
  logic            [   OffWidth-1:0]               other_mark_off;
  logic            [   OffWidth-1:0]               copies_open_off;
  logic            [   OffWidth-1:0]               copies_passed_off;
  logic            [   OffWidth-1:0]               fail_committed_off;
  logic            [   OffWidth-1:0]               fail_other_off;
  logic            [   OffWidth-1:0]               fail_top_off;
  logic            [   OffWidth-1:0]               hole_change;
  logic            [   OffWidth-1:0]               top_then;
  logic                                            holes_then_one;
  logic                                            holes_then_zero;
  logic                                            touched_reason;

  // the record after it
  logic                                            after_enabled;
  logic                                            after_same;
  logic                                            after_unrolled;
  logic                                            after_one;
  logic            [   OffWidth-1:0]               after_top;
  logic                                            after_stale;
  logic                                            after_fills;
  logic            [NumSessions-1:0]               after_others;
  logic                                            after_beyond;
  logic                                            after_alone;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      commit_point[s] = ses_q[s].commit_point;
    end
  end

  assign restart = op.op == MRG_SES && op.ses_kind != SES_DISABLE;
  assign beyond_now = frame_d[LineA].beyond || frame_d[LineB].beyond;

  // The slot's session takes the op's new state and the others keep theirs.
  // The hole count of the op's session is the latest signal here, so it is
  // only ever compared against values prepared without it.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      op_touches[s] = op.op != MRG_NONE && op.rec.slot == SlotWidth'(s);
      reason[s] = op_touches[s] ? ses_op.enabled && (ses_op.holes != '0 || ses_op.stale) :
          ses_q[s].enabled && (ses_q[s].holes != '0 || ses_q[s].stale);
    end
  end

  // Only tokens held from earlier cycles are checked. A token on the ports
  // is taken at once, and then the state after it is in time, or it waits
  // and is held by the next cycle. This keeps the ports off this path.
  assign next_line = held[LineB].count != '0 &&
      (held[LineA].count == '0 || held[LineB].age[0] > held[LineA].age[0]);
  assign other_line = !next_line;

  // the line's second token against the other line's first, line A first
  // on a tie
  always_comb begin
    if (held[next_line].count < LineQueueCountWidth'(2)) begin
      same_first = 1'b0;
    end else if (held[other_line].count == '0) begin
      same_first = 1'b1;
    end else if (next_line == LineA) begin
      same_first = held[LineA].age[1] >= held[LineB].age[0];
    end else begin
      same_first = held[LineB].age[1] > held[LineA].age[0];
    end
  end

  always_comb begin
    next = '0;
    next.valid = held[next_line].count != '0;
    next.tok = held[next_line].tok[0];
    next.slot = next.tok.rec.slot;
    next.index = next.tok.rec.seq[IdxWidth-1:0];

    after = '0;
    after.valid = next.valid && (same_first || held[other_line].count != '0);
    after.tok = same_first ? held[next_line].tok[1] : held[other_line].tok[0];
    after.slot = after.tok.rec.slot;
    after.index = after.tok.rec.seq[IdxWidth-1:0];
  end

  btw_win_head_check u_next_check (
      .record      (next.valid && !next.tok.is_vrd),
      .slot        (next.slot),
      .seq         (next.tok.rec.seq),
      .commit_point(commit_point),
      .rows        (rows),
      .restart     (restart),
      .restart_slot(op.rec.slot),
      .restart_seq (op.rec.seq),
      .offset      (next_offset),
      .unseen      (next_unseen_now)
  );

  btw_win_head_check u_after_check (
      .record      (after.valid && !after.tok.is_vrd),
      .slot        (after.slot),
      .seq         (after.tok.rec.seq),
      .commit_point(commit_point),
      .rows        (rows),
      .restart     (restart),
      .restart_slot(op.rec.slot),
      .restart_seq (op.rec.seq),
      .offset      (after_offset),
      .unseen      (after_unseen_now)
  );

  // The bitmap is read before the op in the slot, which can mark a number
  // seen or roll its frame back, keeping numbers with a copy parked on the
  // other line. A good verdict or a declaration only frees numbers below the
  // new commit point, which stay duplicates. A session command or
  // declaration never sits ahead of a held token.
  assign op_token = op.op == MRG_REC || op.op == MRG_VRD;
  assign op_verdict = op.op == MRG_VRD;
  assign op_rollback = op.op == MRG_VRD && op.vrd != VRD_OK && frame_q[op.line].open &&
      frame_q[op.line].slot == op.rec.slot && ses_q[op.rec.slot].enabled;

  always_comb begin
    next_unseen = next_unseen_now || (op_rollback && op.rec.slot == next.slot &&
        !next_offset.below && !next_offset.distant && pend_mask_q[op.line][next.index] &&
        !park_mask_q[!op.line][next.index]);
    if (op_accept && op.rec.slot == next.slot && op.rec.seq[IdxWidth-1:0] == next.index) begin
      next_unseen = 1'b0;
    end

    after_unseen = after_unseen_now || (op_rollback && op.rec.slot == after.slot &&
        !after_offset.below && !after_offset.distant && pend_mask_q[op.line][after.index] &&
        !park_mask_q[!op.line][after.index]);
    if (op_accept && op.rec.slot == after.slot && op.rec.seq[IdxWidth-1:0] == after.index) begin
      after_unseen = 1'b0;
    end
  end

  // the session the next op touches: a record's own, or a verdict's frame.
  // Offsets count from the commit point before the slot's op.
  assign next_record = !next.tok.is_vrd;
  assign touched = next_record ? next.slot : frame_d[next_line].slot;
  assign touched_base = ses_q[touched].commit_point[OffWidth-1:0];

  always_comb begin
    if (op_touches[touched]) begin
      touched_enabled       = ses_op.enabled;
      touched_stale         = ses_op.stale;
      touched_top           = span(ses_op.top_end, touched_base);
      touched_committed_end = ses_op.committed_end;
      touched_one           = ses_op.holes == OffWidth'(1);
    end else begin
      touched_enabled       = ses_q[touched].enabled;
      touched_stale         = ses_q[touched].stale;
      touched_top           = span(ses_q[touched].top_end, touched_base);
      touched_committed_end = ses_q[touched].committed_end;
      touched_one           = ses_q[touched].holes == OffWidth'(1);
    end
  end

  // the next record fills the last hole of its session, which alone holds
  // the inhibit
  assign next_fills = next.valid && next_record && touched_enabled && !touched_stale &&
      touched_one && next_unseen && next_offset.off < touched_top;

  always_comb begin
    logic [NumSessions-1:0] others;
    others = reason;
    others[next.slot] = 1'b0;
    next_alone = others == '0 && !beyond_now;
  end

  // a record at or past the window from the old commit point may be taken
  // once the slot's op has moved it, so it is not predicted
  assign next_far = next_record && touched_enabled && !next_offset.below &&
      (next_offset.distant || next_offset.off >= OffWidth'(WindowSize));
  assign next_accept = next_record && touched_enabled && next_unseen &&
      next_offset.off < OffWidth'(WindowSize);

  // verdict of the frame on the next op's line
  assign next_active = !next_record && frame_d[next_line].open && touched_enabled;
  assign next_stale = next_active && next.tok.vrd == VRD_OK && frame_d[next_line].beyond &&
      !touched_stale;
  assign next_rollback = next_active && next.tok.vrd != VRD_OK;

  // A rollback replays the copies parked on the other line, which may raise
  // the committed mark and the other line's mark, and lowers the top to the
  // higher of the two. The old commit point serves as the base because a
  // verdict of the same session in the slot, which could move it, blocks the
  // prediction.
  assign copies_open = park_d[other_line].valid & park_d[other_line].open;
  assign copies_passed = park_d[other_line].valid & ~park_d[other_line].open;
  assign committed_off = span(touched_committed_end, touched_base);
  assign other_tracks = frame_d[other_line].open && frame_d[other_line].slot == touched;
  assign other_mark_off = other_tracks && frame_d[other_line].pend != '0 ? span(
      frame_d[other_line].mark_end, touched_base
  ) : '0;
  assign copies_open_off = copies_open != '0 ? span(
      park_d[other_line].open_top_end, touched_base
  ) : '0;
  assign copies_passed_off = copies_passed != '0 ? span(
      park_d[other_line].passed_top_end, touched_base
  ) : '0;
  assign fail_committed_off = copies_passed_off > committed_off ? copies_passed_off : committed_off;
  assign fail_other_off = copies_open_off > other_mark_off ? copies_open_off : other_mark_off;
  assign fail_top_off = fail_other_off > fail_committed_off ? fail_other_off : fail_committed_off;

  // change of the hole count by the next op, and the top after it
  always_comb begin
    hole_change = '0;
    top_then = touched_top;
    if (next_accept) begin
      if (next_offset.off < touched_top) begin
        hole_change = '1;
      end else begin
        hole_change = next_offset.off - touched_top;
        top_then = next_offset.off + 1'b1;
      end
    end else if (next_rollback) begin
      hole_change = fail_top_off - touched_top + OffWidth'(ones(frame_d[next_line].pend)) -
          OffWidth'(ones(park_d[other_line].valid));
      top_then = fail_top_off;
    end
  end

  // holes after the next op, one or none, by the count before it
  always_comb begin
    logic [OffWidth-1:0] one_then;
    logic [OffWidth-1:0] zero_then;
    one_then  = OffWidth'(1) - hole_change;
    zero_then = '0 - hole_change;
    if (op_touches[touched]) begin
      holes_then_one  = ses_op.holes == one_then;
      holes_then_zero = ses_op.holes == zero_then;
    end else begin
      holes_then_one  = ses_q[touched].holes == one_then;
      holes_then_zero = ses_q[touched].holes == zero_then;
    end
  end

  assign touched_reason = touched_enabled && (!holes_then_zero || touched_stale || next_stale);

  // the record after the next op, against the state after both
  assign after_same = next_accept && touched == after.slot && next_offset.off == after_offset.off;
  assign after_unrolled = next_rollback && touched == after.slot && !after_offset.below &&
      !after_offset.distant && pend_mask_d[next_line][after.index] &&
      !park_mask_d[other_line][after.index];

  always_comb begin
    if (touched == after.slot) begin
      after_enabled = touched_enabled;
      after_one     = holes_then_one;
      after_top     = top_then;
      after_stale   = touched_stale || next_stale;
    end else if (op_touches[after.slot]) begin
      after_enabled = ses_op.enabled;
      after_one     = ses_op.holes == OffWidth'(1);
      after_top     = span(ses_op.top_end, ses_q[after.slot].commit_point[OffWidth-1:0]);
      after_stale   = ses_op.stale;
    end else begin
      after_enabled = ses_q[after.slot].enabled;
      after_one     = ses_q[after.slot].holes == OffWidth'(1);
      after_top     = span(ses_q[after.slot].top_end, ses_q[after.slot].commit_point[OffWidth-1:0]);
      after_stale   = ses_q[after.slot].stale;
    end
  end

  assign after_fills = after.valid && !after.tok.is_vrd && after_enabled && !after_stale &&
      after_one && ((after_unseen && !after_same) || after_unrolled) && after_offset.off < after_top;

  always_comb begin
    after_others = reason;
    after_others[touched] = touched_reason;
    after_others[after.slot] = 1'b0;
  end

  // a verdict closes its frame, and a good one over a record beyond the
  // window makes the session stale
  assign after_beyond = frame_d[other_line].beyond || (frame_d[next_line].beyond && next_record);
  assign after_alone = after_others == '0 && !after_beyond && !next_far &&
      !(next_rollback && op_verdict && op.rec.slot == touched);

  assign early = op_token && ((next_fills && next_alone) || (after_fills && after_alone));

endmodule
