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
    input logic            [EventQueueCountWidth-1:0]                          event_count,
    input btw_win_park_t   [            NumLines-1:0]                          park,
    input logic            [            NumLines-1:0][         WindowSize-1:0] park_mask,
    input logic            [            NumLines-1:0][         WindowSize-1:0] open_mask,
    input logic            [            NumLines-1:0][         WindowSize-1:0] pend_mask,
    input btw_win_copy_t                                                       park_index,
    input btw_win_copies_t                                                     replay,
    input btw_win_copies_t                                                     replay_open,
    input logic                                                                park_refused,
    input logic            [            NumLines-1:0]                          record_held,
    input logic            [            NumLines-1:0][                    2:0] line_push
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
  assert property (live_valid |-> ##2 fill_valid && fill_item.kind == WIN_FILL && !fill_item.replay);

  a_one_outcome :
  assert property ($onehot0(
      {result.accept, result.park, result.duplicate, result.disabled, result.verdict}
  ));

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

  // a line queue takes no token it has no room for
  for (genvar x = 0; x < NumLines; x++) begin : g_line_room
    a_line_queue_room :
    assert property (32'(line_count[x]) + 32'(line_push[x][0]) + 32'(line_push[x][1]) -
        32'(line_push[x][2]) <= 32'(LineQueueDepth))
    else $error("line %0d queue overflows", x);
  end

  // Verdict order at the output, counted per line. A live fill leaves 2
  // cycles after its decision, and every verdict of its line decided before
  // that has left by then, the last one possibly travelling with the fill. A
  // verdict action leaves only after every replay pending on its frame,
  // that is every replay of its line marked pending decided before it.
  localparam int DueDepth = 16;

  logic [NumLines-1:0] vrd_out;
  logic [NumLines-1:0] live_out;
  logic [NumLines-1:0] open_replay_out;

  for (genvar x = 0; x < NumLines; x++) begin : g_order
    int unsigned       vrd_decided;
    int unsigned       decided_1;
    int unsigned       decided_2;
    int unsigned       vrd_sent;
    int unsigned       open_decided;
    int unsigned       open_sent;
    int unsigned       due          [DueDepth];
    logic        [3:0] due_head;
    logic        [3:0] due_tail;

    assign vrd_out[x] = fill_valid && (fill_item.kind == WIN_FILL ?
        fill_item.verdict_valid && fill_item.verdict_line == x[0] : fill_item.line == x[0]);
    assign live_out[x] = fill_valid && fill_item.kind == WIN_FILL && !fill_item.replay &&
        fill_item.line == x[0];
    assign open_replay_out[x] = fill_valid && fill_item.kind == WIN_FILL && fill_item.replay &&
        fill_item.pending && fill_item.line == x[0];

    a_verdict_before_next_fill :
    assert property (live_out[x] |-> vrd_sent + 32'(vrd_out[x]) >= decided_2)
    else
      $error(
          "line %0d fill ahead of a verdict of its line decided before it (%0d of %0d sent)",
          x,
          vrd_sent + 32'(vrd_out[x]),
          decided_2
      );

    a_replays_before_verdict :
    assert property (vrd_out[x] |-> due_head != due_tail && open_sent >= due[due_head])
    else $error("line %0d verdict ahead of a replay pending on its frame", x);

    a_hold_behind_verdict :
    assert property (record_held[x] |-> vrd_decided > vrd_sent ||
        (op.op == MRG_VRD && op.line == x[0]))
    else $error("line %0d record held with no verdict of its line waiting", x);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        vrd_decided <= 0;
        decided_1   <= 0;
        decided_2   <= 0;
        vrd_sent    <= 0;
        open_decided <= 0;
        open_sent   <= 0;
        due_head    <= '0;
        due_tail    <= '0;
      end else begin
        decided_1 <= vrd_decided;
        decided_2 <= decided_1;
        if (vrd_out[x]) begin
          vrd_sent <= vrd_sent + 1;
          due_head <= due_head + 1'b1;
        end
        if (open_replay_out[x]) open_sent <= open_sent + 1;
        if (result.verdict && op.line != x[0]) begin
          open_decided <= open_decided + 32'($countones(replay & replay_open));
        end
        if (result.verdict && op.line == x[0]) begin
          vrd_decided <= vrd_decided + 1;
          due[due_tail] <= open_decided;
          due_tail <= due_tail + 1'b1;
        end
      end
    end
  end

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

  // parked copies: the masks follow the entries (they are cleared when the
  // other line's frame opens), a line's copies are numbers
  // pending on the other line and never on its own, and a park is refused
  // only when all 8 entries hold parked copies
  for (genvar x = 0; x < NumLines; x++) begin : g_park
    localparam int Other = NumLines - 1 - x;

    a_park_mask_entries :
    assert property (frame[Other].open |-> $countones(
        park_mask[x]
    ) == $countones(
        park[x].valid
    ) && $countones(
        open_mask[x]
    ) == $countones(
        park[x].valid & park[x].open
    ) && (open_mask[x] & ~park_mask[x]) == '0);

    a_parked_pending_other :
    assert property (park[x].valid != '0 |-> frame[Other].open &&
        (park_mask[x] & ~pend_mask[Other]) == '0);

    a_parked_not_pending_own :
    assert property (frame[x].open && frame[Other].open && frame[x].slot == frame[Other].slot |->
        (park_mask[x] & pend_mask[x]) == '0);

    a_parked_at_most :
    assert property ($countones(
        park[x].valid
    ) + $countones(
        park[x].busy
    ) <= ParkPerLine && (park[x].valid & park[x].busy) == '0);
  end

  a_park_refused_full :
  assert property (park_refused |-> park[op.line].valid == '1);

  // no number is accepted while it is pending or committed. The scoreboard
  // reads back what it wrote in the same step.
  /* verilator lint_off BLKSEQ */
  bit [SeqWidth-1:0] pending[NumLines][$];
  bit [SlotWidth-1:0] pending_slot[NumLines];
  bit committed[NumSessions][bit [SeqWidth-1:0]];
  bit [SeqWidth-1:0] parked_seq[NumLines][ParkPerLine];

  // deferred items in decision order, with the cycle of the decision
  typedef struct {
    bit                replay;
    btw_win_kind_e     kind;
    bit                line;
    bit                pending;
    bit [SeqWidth-1:0] seq;
    longint            decided;
  } deferred_t;
  deferred_t deferred[$];
  longint cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < NumLines; x++) pending[x].delete();
      for (int s = 0; s < NumSessions; s++) committed[s].delete();
      deferred.delete();
      cycle = 0;
    end else begin
      cycle++;

      // output order: deferred items as decided, a verdict that travels with
      // a fill counting first, and a live fill never ahead of a verdict of its
      // line decided before it
      if (fill_valid && fill_item.verdict_valid) begin
        a_carried_order :
        assert (deferred.size() != 0 && !deferred[0].replay &&
                deferred[0].line == fill_item.verdict_line &&
                (deferred[0].kind == WIN_COMMIT) == fill_item.verdict_good)
        else $error("window verdict out of decision order");
        if (deferred.size() != 0) void'(deferred.pop_front());
      end
      if (fill_valid && fill_item.kind == WIN_FILL && !fill_item.replay) begin
        foreach (deferred[k]) begin
          a_live_behind_verdict :
          assert (deferred[k].replay || deferred[k].line != fill_item.line ||
                  deferred[k].decided >= cycle - 2)
          else $error("line %0d fill overtakes its line's verdict", fill_item.line);
        end
      end else if (fill_valid) begin
        a_deferred_order :
        assert (deferred.size() != 0 && deferred[0].replay == fill_item.replay &&
                deferred[0].line == fill_item.line && (fill_item.replay ?
            deferred[0].pending == fill_item.pending && deferred[0].seq == fill_item.seq :
            deferred[0].kind == fill_item.kind))
        else $error("window item out of decision order");
        if (deferred.size() != 0) void'(deferred.pop_front());
      end

      if (result.park) parked_seq[op.line][park_index] = op.rec.seq;
      if (result.verdict) begin
        deferred.push_back('{1'b0, result.verdict_good ? WIN_COMMIT : WIN_ROLLBACK, op.line, 1'b0,
                           '0, cycle});
        for (int e = 0; e < ParkPerLine; e++) begin
          if (replay[e]) begin
            deferred.push_back('{1'b1, WIN_FILL, !op.line, replay_open[e], parked_seq[!op.line][e],
                               cycle});
          end
        end
      end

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
        for (int e = 0; e < ParkPerLine; e++) begin
          if (replay[e] && replay_open[e]) begin
            if (pending[!op.line].size() == 0) pending_slot[!op.line] = op_slot;
            pending[!op.line].push_back(parked_seq[!op.line][e]);
          end else if (replay[e]) begin
            committed[op_slot][parked_seq[!op.line][e]] = 1'b1;
          end
        end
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
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill.valid),
    .fill_item(fill.item),
    .req_valid(lkp.req_valid),
    .req_opt_id(lkp.req_opt_id),
    .gap_inhibit(gap_inhibit),
    .op(op),
    .result(result),
    .op_slot(u_core.slot),
    .any_reason(u_core.any_reason),
    .ses(u_core.ses_q),
    .rows(u_core.rows_q),
    .frame(u_core.frame_q),
    .line_count({u_merge.g_line[1].u_queue.count, u_merge.g_line[0].u_queue.count}),
    .head_valid(head_valid),
    .head_age(u_merge.head_age),
    .live_valid(result.accept),
    .verdict_push(u_out.defer_push),
    .verdict_full(u_out.u_defer_queue.full),
    .verdict_pop(u_out.defer_pop),
    .event_count(u_evq.count),
    .park(u_core.park_q),
    .park_mask(u_core.park_mask_q),
    .open_mask(u_core.open_mask_q),
    .pend_mask(u_core.pend_mask_q),
    .park_index(park_index),
    .replay(replay),
    .replay_open(replay_open),
    .park_refused(op.op == MRG_REC && result.duplicate && u_core.u_op.pending_other &&
        !u_core.u_op.pending_own && !u_core.u_op.parked_own && !u_core.u_op.rec_below),
    .record_held(record_held),
    .line_push({
      u_merge.g_line[1].u_queue.pop_slot,
      u_merge.g_line[1].u_queue.push_second_valid,
      u_merge.g_line[1].u_queue.push_first_valid,
      u_merge.g_line[0].u_queue.pop_slot,
      u_merge.g_line[0].u_queue.push_second_valid,
      u_merge.g_line[0].u_queue.push_first_valid
    })
);
