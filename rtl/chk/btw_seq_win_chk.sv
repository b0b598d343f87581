module btw_seq_win_chk
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                fill_valid,
    input btw_win_item_t                                                       fill_item,
    input logic                                                                req_valid,
    input logic            [          OptIdWidth-1:0]                          req_opt_id,
    input logic                                                                gap_inhibit,
    input btw_win_op_t                                                         op,
    input btw_win_result_t                                                     result,
    input logic            [           SlotWidth-1:0]                          op_slot,
    input logic                                                                any_reason,
    input btw_win_ses_t    [         NumSessions-1:0]                          ses,
    input logic            [         NumSessions-1:0][         WindowSize-1:0] rows,
    input btw_win_frame_t  [            NumLines-1:0]                          frame,
    input logic            [            NumLines-1:0][LineQueueCountWidth-1:0] line_count,
    input logic            [            NumLines-1:0]                          head_valid,
    input logic            [            NumLines-1:0][         StampWidth-1:0] head_age,
    input logic                                                                live_valid,
    input logic                                                                verdict_push,
    input logic                                                                verdict_full,
    input logic                                                                verdict_pop,
    input logic            [EventQueueCountWidth-1:0]                          event_count
);

  logic reason_now;

  always_comb begin
    reason_now = frame[LineA].beyond || frame[LineB].beyond;
    for (int s = 0; s < NumSessions; s++) begin
      reason_now |= ses[s].enabled && (ses[s].holes != '0 || ses[s].stale);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // fills
  a_live_fill_after_lookup :
  assert property (fill_valid && fill_item.kind == WIN_FILL && !fill_item.replay |-> $past(
      req_valid, 2
  ) && $past(
      req_opt_id, 2
  ) == fill_item.opt_id);

  a_accept_gives_fill :
  assert property (result.accept |-> ##2 fill_valid && fill_item.kind == WIN_FILL &&
      fill_item.seq == $past(
      op.rec.seq, 2
  ) && fill_item.line == $past(
      op.line, 2
  ));

  a_live_fill_not_displaced :
  assert property (live_valid |-> ##1 fill_valid && fill_item.kind == WIN_FILL);

  a_one_outcome :
  assert property ($onehot0({result.accept, result.duplicate, result.disabled, result.verdict}));

  a_inhibit_released :
  assert property (!reason_now && !$past(any_reason) |-> !gap_inhibit);

  // queues
  a_line_queue_a :
  assert property (line_count[LineA] <= LineQueueCountWidth'(LineQueueDepth));
  a_line_queue_b :
  assert property (line_count[LineB] <= LineQueueCountWidth'(LineQueueDepth));
  a_merge_age_a :
  assert property (head_valid[LineA] |-> head_age[LineA] < StampWidth'((1 << StampWidth) - 1));
  a_merge_age_b :
  assert property (head_valid[LineB] |-> head_age[LineB] < StampWidth'((1 << StampWidth) - 1));
  a_verdict_queue :
  assert property (!(verdict_push && verdict_full && !verdict_pop));
  a_event_queue :
  assert property (event_count <= EventQueueCountWidth'(EventQueueDepth));

  // one session per frame
  a_frame_session :
  assert property (op.op == MRG_REC && frame[op.line].open |-> frame[op.line].slot == op.rec.slot);

  // session bookkeeping
  for (genvar s = 0; s < NumSessions; s++) begin : g_session
    logic [2*WindowSize-1:0] doubled;
    logic [  WindowSize-1:0] from_commit;
    logic [    OffWidth-1:0] committed_off;
    logic [    OffWidth-1:0] top_off;
    logic [    OffWidth-1:0] mark_off;
    logic [    OffWidth-1:0] unseen;
    logic [    OffWidth-1:0] unseen_committed;
    logic [    OffWidth-1:0] unseen_marked;

    function automatic logic [WindowSize-1:0] first_slots(logic [OffWidth-1:0] count);
      return count[IdxWidth] ? '1 : ~({WindowSize{1'b1}} << count[IdxWidth-1:0]);
    endfunction

    // the bitmap turned so that bit 0 is the commit point
    assign doubled = {rows[s], rows[s]} >> ses[s].commit_point[IdxWidth-1:0];
    assign from_commit = doubled[WindowSize-1:0];
    assign committed_off = span(ses[s].committed_end, ses[s].commit_point[OffWidth-1:0]);
    assign top_off = span(ses[s].top_end, ses[s].commit_point[OffWidth-1:0]);
    assign mark_off = span(
        ses[s].timer_mark_end, ses[s].commit_point[OffWidth-1:0]
    ) > OffWidth'(WindowSize) ? '0 : span(
        ses[s].timer_mark_end, ses[s].commit_point[OffWidth-1:0]
    );
    assign unseen = OffWidth'($countones(~from_commit & first_slots(top_off)));
    assign unseen_committed = OffWidth'($countones(~from_commit & first_slots(committed_off)));
    assign unseen_marked = OffWidth'($countones(~from_commit & first_slots(mark_off)));

    a_marks_ordered :
    assert property (ses[s].enabled |-> committed_off <= top_off &&
        top_off <= OffWidth'(WindowSize) && ses[s].holes_committed <= ses[s].holes)
    else
      $error(
          "session %0d: E %0d committed %0d top %0d holes %0d below %0d",
          s,
          ses[s].commit_point,
          committed_off,
          top_off,
          ses[s].holes,
          ses[s].holes_committed
      );

    a_holes_counted :
    assert property (ses[s].enabled |-> ses[s].holes == unseen &&
        ses[s].holes_committed == unseen_committed);

    a_marked_holes :
    assert property (ses[s].enabled && ses[s].timer_run |-> mark_off <= committed_off &&
        ses[s].holes_marked == unseen_marked);
  end

  // no number is accepted while it is pending or committed. The scoreboard
  // reads back what it wrote in the same step.
  /* verilator lint_off BLKSEQ */
  bit [SeqWidth-1:0] pending[NumLines][$];
  bit [SlotWidth-1:0] pending_slot[NumLines];
  bit committed[NumSessions][bit [SeqWidth-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < NumLines; x++) pending[x].delete();
      for (int s = 0; s < NumSessions; s++) committed[s].delete();
    end else begin
      if (result.accept) begin
        a_not_committed :
        assert (!committed[op_slot].exists(op.rec.seq))
        else
          $error("number %0d of session %0d accepted again after its commit", op.rec.seq, op_slot);
        for (int x = 0; x < NumLines; x++) begin
          if (pending_slot[x] == op_slot) begin
            for (int k = 0; k < pending[x].size(); k++) begin
              a_not_pending :
              assert (pending[x][k] != op.rec.seq)
              else $error("number %0d of session %0d accepted while pending", op.rec.seq, op_slot);
            end
          end
        end
        if (pending[op.line].size() == 0) pending_slot[op.line] = op_slot;
        pending[op.line].push_back(op.rec.seq);
      end
      if (result.verdict) begin
        if (result.verdict_good) begin
          for (int k = 0; k < pending[op.line].size(); k++) begin
            committed[pending_slot[op.line]][pending[op.line][k]] = 1'b1;
          end
        end
        pending[op.line].delete();
        // numbers below the commit point cannot come back in
        begin
          bit [SeqWidth-1:0] n;
          if (committed[op_slot].first(n) != 0) begin
            while (n < ses[op_slot].commit_point) begin
              committed[op_slot].delete(n);
              if (committed[op_slot].first(n) == 0) break;
            end
          end
        end
      end
      if (op.op == MRG_SES) begin
        committed[op_slot].delete();
        for (int x = 0; x < NumLines; x++) begin
          if (pending_slot[x] == op_slot) pending[x].delete();
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind btw_seq_win btw_seq_win_chk u_seq_win_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (fill.valid),
    .fill_item   (fill.item),
    .req_valid   (lkp.req_valid),
    .req_opt_id  (lkp.req_opt_id),
    .gap_inhibit (gap_inhibit),
    .op          (op),
    .result      (result),
    .op_slot     (u_core.slot),
    .any_reason  (u_core.any_reason),
    .ses         (u_core.ses_q),
    .rows        (u_core.rows_q),
    .frame       (u_core.frame_q),
    .line_count  ({u_merge.g_line[1].u_queue.count, u_merge.g_line[0].u_queue.count}),
    .head_valid  (head_valid),
    .head_age    (u_merge.head_age),
    .live_valid  (u_out.live_valid_q),
    .verdict_push(result.verdict),
    .verdict_full(u_out.u_verdict_queue.full),
    .verdict_pop (u_out.verdict_pop),
    .event_count (u_evq.count)
);
