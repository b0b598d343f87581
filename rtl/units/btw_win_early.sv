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
    input  logic           [   NumLines-1:0][WindowSize-1:0] park_mask_q,
    input  btw_win_held_t  [   NumLines-1:0]                 held,
    input  logic           [   NumLines-1:0]                 record_hold,
    output logic                                             early
);

  logic            [NumSessions-1:0][SeqWidth-1:0] commit_point;
  logic                                            restart;
  logic                                            op_token;
  logic                                            op_rollback;
  logic            [NumSessions-1:0]               op_touches;
  logic            [NumSessions-1:0]               reason;
  logic                                            beyond_now;

  // the first held token in merge order
  logic                                            next_line;
  logic                                            next_valid;
  logic                                            next_record;
  logic            [   SeqWidth-1:0]               next_seq;
  logic            [  SlotWidth-1:0]               next_slot;
  logic            [   IdxWidth-1:0]               next_index;
  btw_win_offset_t                                 next_offset;
  logic                                            next_unseen_now;
  logic                                            next_unseen;

  // its session after the slot's op
  logic                                            touched_enabled;
  logic                                            touched_stale;
  logic            [   OffWidth-1:0]               touched_top;
  logic                                            touched_one;

  logic                                            next_fills;
  logic                                            next_alone;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      commit_point[s] = ses_q[s].commit_point;
    end
  end

  assign restart = op.op == MRG_SES && op.ses_kind != SES_DISABLE;
  assign beyond_now = frame_d[LineA].beyond || frame_d[LineB].beyond;

  // The slot's session takes the op's new state and the others keep theirs.
  // The op's hole count is the latest signal here, so it only meets a
  // constant and the record's offset, which are ready a cycle early.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      op_touches[s] = op.op != MRG_NONE && op.rec.slot == SlotWidth'(s);
      reason[s] = op_touches[s] ? ses_op.enabled && (ses_op.holes != '0 || ses_op.stale) :
          ses_q[s].enabled && (ses_q[s].holes != '0 || ses_q[s].stale);
    end
  end

  // Only the first token held from an earlier cycle is checked. A token on
  // the ports is taken at once, and then the state after it is in time, or
  // it is held by the next cycle. At the ports a record waits at most one
  // merge slot, so a record behind a second held token is not predicted.
  assign next_line = held[LineB].count != '0 &&
      (held[LineA].count == '0 || held[LineB].age[0] > held[LineA].age[0]);
  assign next_valid = held[next_line].count != '0;
  assign next_record = !held[next_line].tok[0].is_vrd;
  assign next_slot = held[next_line].tok[0].rec.slot;
  assign next_seq = held[next_line].tok[0].rec.seq;
  assign next_index = next_seq[IdxWidth-1:0];

  btw_win_head_check u_next_check (
      .record      (next_valid && next_record),
      .slot        (next_slot),
      .seq         (next_seq),
      .commit_point(commit_point),
      .rows        (rows),
      .restart     (restart),
      .restart_slot(op.rec.slot),
      .restart_seq (op.rec.seq),
      .offset      (next_offset),
      .unseen      (next_unseen_now)
  );

  // The bitmap is read before the op in the slot, which can mark a number
  // seen or roll its frame back, keeping numbers with a copy parked on the
  // other line. A good verdict or a declaration only frees numbers below the
  // new commit point, which stay duplicates. A session command or
  // declaration in the slot gives no early release.
  assign op_token = op.op == MRG_REC || op.op == MRG_VRD;
  assign op_rollback = op.op == MRG_VRD && op.vrd != VRD_OK && frame_q[op.line].open &&
      frame_q[op.line].slot == op.rec.slot && ses_q[op.rec.slot].enabled;

  always_comb begin
    next_unseen = next_unseen_now || (op_rollback && op.rec.slot == next_slot &&
        !next_offset.below && !next_offset.distant && pend_mask_q[op.line][next_index] &&
        !park_mask_q[!op.line][next_index]);
    if (op_accept && op.rec.slot == next_slot && op.rec.seq[IdxWidth-1:0] == next_index) begin
      next_unseen = 1'b0;
    end
  end

  // offsets count from the commit point before the slot's op
  always_comb begin
    logic [OffWidth-1:0] base;
    base = ses_q[next_slot].commit_point[OffWidth-1:0];
    if (op_touches[next_slot]) begin
      touched_enabled = ses_op.enabled;
      touched_stale   = ses_op.stale;
      touched_top     = span(ses_op.top_end, base);
      touched_one     = ses_op.holes == OffWidth'(1);
    end else begin
      touched_enabled = ses_q[next_slot].enabled;
      touched_stale   = ses_q[next_slot].stale;
      touched_top     = span(ses_q[next_slot].top_end, base);
      touched_one     = ses_q[next_slot].holes == OffWidth'(1);
    end
  end

  // the next record fills the last hole of its session, which alone holds
  // the inhibit. A line held by the interlock does not send its record.
  assign next_fills = next_valid && next_record && !record_hold[next_line] &&
      touched_enabled && !touched_stale && touched_one && next_unseen &&
      next_offset.off < touched_top;

  always_comb begin
    logic [NumSessions-1:0] others;
    others = reason;
    others[next_slot] = 1'b0;
    next_alone = others == '0 && !beyond_now;
  end

  assign early = op_token && next_fills && next_alone;

endmodule
