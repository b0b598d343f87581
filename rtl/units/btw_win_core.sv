module btw_win_core
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  btw_win_op_t                                        op,
    input  logic            [GapTimerWidth-1:0]                gap_timer,
    input  logic            [     NumLines-1:0]                head_valid,
    input  btw_win_tok_t    [     NumLines-1:0]                head,
    output btw_win_offset_t [     NumLines-1:0]                head_offset,
    input  btw_win_held_t   [     NumLines-1:0]                held,
    input  logic            [     NumLines-1:0]                record_hold,
    input  logic            [    SlotWidth-1:0]                lost_slot,
    input  logic            [    SlotWidth-1:0]                slot_next,
    output logic            [     NumLines-1:0]                frame_open,
    output logic            [     NumLines-1:0][SlotWidth-1:0] frame_slot,
    output logic            [  NumSessions-1:0]                lost_request,
    output btw_win_result_t                                    result,
    output btw_win_copy_t                                      park_index,
    output btw_win_copies_t                                    replay,
    output btw_win_copies_t                                    replay_open,
    input  btw_win_copies_t [     NumLines-1:0]                replay_free,
    output logic                                               gap_inhibit,
    output logic            [  NumSessions-1:0][          1:0] session_state
);

  btw_win_ses_t   [NumSessions-1:0]                 ses_q;
  btw_win_ses_t   [NumSessions-1:0]                 ses_d;
  btw_win_ses_t   [NumSessions-1:0]                 ses_after_op;
  logic           [NumSessions-1:0][WindowSize-1:0] rows_q;
  btw_win_frame_t [   NumLines-1:0]                 frame_q;
  btw_win_frame_t [   NumLines-1:0]                 frame_d;
  logic           [   NumLines-1:0][WindowSize-1:0] pend_mask_q;
  logic           [   NumLines-1:0][WindowSize-1:0] pend_mask_d;
  btw_win_park_t  [   NumLines-1:0]                 park_q;
  btw_win_park_t  [   NumLines-1:0]                 park_d;
  logic           [   NumLines-1:0][WindowSize-1:0] park_mask_q;
  logic           [   NumLines-1:0][WindowSize-1:0] park_mask_d;
  logic           [   NumLines-1:0][WindowSize-1:0] open_mask_q;
  logic           [   NumLines-1:0][WindowSize-1:0] open_mask_d;

  logic           [NumSessions-1:0][  SeqWidth-1:0] commit_point;
  logic                                             restart;

  logic           [  SlotWidth-1:0]                 slot;
  logic           [   OffWidth-1:0]                 advance;
  logic           [   OffWidth-1:0]                 advance_fwd;
  logic           [   OffWidth-1:0]                 fwd_advance_q;
  logic           [  SlotWidth-1:0]                 fwd_slot_q;
  btw_win_ses_t                                     ses_op_next;
  logic           [ WindowSize-1:0]                 row_next;
  logic                                             row_write;
  logic                                             timer_restart;
  logic           [   OffWidth-1:0]                 lost_length;
  logic           [ WindowSize-1:0]                 lost_range;
  logic           [ WindowSize-1:0]                 lost_range_q;
  btw_win_ses_t                                     ses_sel_d;
  btw_win_ses_t                                     ses_sel_q;
  logic           [ WindowSize-1:0]                 row_sel_d;
  logic           [ WindowSize-1:0]                 row_sel_q;

  logic           [NumSessions-1:0]                 reason;
  logic                                             beyond_open;
  logic                                             any_reason;
  logic                                             early;

  // token checks before the merge
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      commit_point[s] = ses_q[s].commit_point;
    end
  end

  assign restart = op.op == MRG_SES && op.ses_kind != SES_DISABLE;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar line = 0; line < NumLines; line++) begin : g_check
    btw_win_head_check u_check (
        .record      (head_valid[line] && !head[line].is_vrd),
        .slot        (head[line].rec.slot),
        .seq         (head[line].rec.seq),
        .commit_point(commit_point),
        .rows        (rows_q),
        .restart     (restart),
        .restart_slot(op.rec.slot),
        .restart_seq (op.rec.seq),
        .offset      (head_offset[line]),
        .unseen      ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // the merge slot's session and the advance its predecessor made
  assign slot = op.rec.slot;
  assign advance_fwd = fwd_slot_q == slot ? fwd_advance_q : '0;

  for (genvar line = 0; line < NumLines; line++) begin : g_frame
    assign frame_open[line] = frame_q[line].open;
    assign frame_slot[line] = frame_q[line].slot;
  end

  // numbers a loss declaration will cover, prepared while it waits for the
  // merge slot. The merge holds it back behind a verdict of its session.
  assign lost_length = span(
      ses_q[lost_slot].timer_mark_end, ses_q[lost_slot].commit_point[OffWidth-1:0]
  );

  btw_win_range u_lost_range (
      .start (ses_q[lost_slot].commit_point[IdxWidth-1:0]),
      .length(lost_length > OffWidth'(WindowSize) ? '0 : lost_length),
      .mask  (lost_range)
  );

  btw_win_op u_op (
      .op            (op),
      .slot          (slot),
      .advance_fwd   (advance_fwd),
      .ses           (ses_sel_q),
      .row           (row_sel_q),
      .frame         (frame_q),
      .pend_mask     (pend_mask_q),
      .lost_range    (lost_range_q),
      .park          (park_q),
      .park_mask     (park_mask_q),
      .open_mask     (open_mask_q),
      .ses_next      (ses_op_next),
      .row_next      (row_next),
      .row_write     (row_write),
      .frame_next    (frame_d),
      .pend_mask_next(pend_mask_d),
      .park_next     (park_d),
      .park_mask_next(park_mask_d),
      .open_mask_next(open_mask_d),
      .park_index    (park_index),
      .replay        (replay),
      .replay_open   (replay_open),
      .timer_restart (timer_restart),
      .advance       (advance),
      .result        (result)
  );

  // per-session timers
  for (genvar s = 0; s < NumSessions; s++) begin : g_session
    assign ses_after_op[s] = op.op != MRG_NONE && slot == SlotWidth'(s) ? ses_op_next : ses_q[s];

    btw_win_gap_timer u_timer (
        .ses     (ses_after_op[s]),
        .restart (op.op != MRG_NONE && slot == SlotWidth'(s) && timer_restart),
        .period  (gap_timer),
        .ses_next(ses_d[s])
    );

    assign lost_request[s] = ses_q[s].enabled && ses_q[s].timer_run && ses_q[s].timer_count == '0;
    assign reason[s] = ses_d[s].enabled && (ses_d[s].holes != '0 || ses_d[s].stale);
  end

  // the state of the next op's session is picked out a cycle ahead, taking
  // in what this op writes, so that the op starts from flops
  assign ses_sel_d   = ses_d[slot_next];
  assign row_sel_d   = row_write && slot == slot_next ? row_next : rows_q[slot_next];

  // the inhibit follows the state after this op, and is released early
  // when a record held in a line queue fills the last hole
  assign beyond_open = frame_d[LineA].beyond || frame_d[LineB].beyond;
  assign any_reason  = |reason || beyond_open;

  btw_win_early u_early (
      .op         (op),
      .op_accept  (result.accept),
      .ses_q      (ses_q),
      .ses_op     (ses_op_next),
      .rows       (rows_q),
      .frame_q    (frame_q),
      .frame_d    (frame_d),
      .pend_mask_q(pend_mask_q),
      .park_mask_q(park_mask_q),
      .held       (held),
      .record_hold(record_hold),
      .early      (early)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ses_q         <= '0;
      frame_q       <= '0;
      park_q        <= '0;
      fwd_advance_q <= '0;
      fwd_slot_q    <= '0;
      ses_sel_q     <= '0;
      gap_inhibit   <= 1'b0;
      session_state <= '0;
    end else begin
      ses_q   <= ses_d;
      frame_q <= frame_d;
      park_q  <= park_d;
      for (int x = 0; x < NumLines; x++) begin
        park_q[x].busy <= (park_q[x].busy | (x == int'(op.line) ? '0 : replay)) & ~replay_free[x];
      end
      fwd_advance_q <= advance;
      fwd_slot_q    <= slot;
      ses_sel_q     <= ses_sel_d;
      gap_inhibit   <= any_reason && !early;
      for (int s = 0; s < NumSessions; s++) begin
        if (!ses_d[s].enabled) session_state[s] <= SES_STATE_DISABLED;
        else if (ses_d[s].stale) session_state[s] <= SES_STATE_STALE;
        else if (ses_d[s].holes != '0) session_state[s] <= SES_STATE_GAP;
        else session_state[s] <= SES_STATE_LIVE;
      end
    end
  end

  // bitmaps and pending masks are written whole before use
  always_ff @(posedge clk) begin
    pend_mask_q  <= pend_mask_d;
    park_mask_q  <= park_mask_d;
    open_mask_q  <= open_mask_d;
    lost_range_q <= lost_range;
    row_sel_q    <= row_sel_d;
    for (int s = 0; s < NumSessions; s++) begin
      if (row_write && slot == SlotWidth'(s)) rows_q[s] <= row_next;
    end
  end

endmodule
