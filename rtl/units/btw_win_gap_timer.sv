module btw_win_gap_timer
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  btw_win_ses_t                     ses,
    input  logic                             restart,
    input  logic         [GapTimerWidth-1:0] period,
    output btw_win_ses_t                     ses_next
);

  // runs while an unseen number lies below the committed mark, and never in
  // a stale session
  always_comb begin
    ses_next = ses;
    if (!ses.enabled || ses.stale || ses.holes_committed == '0 || period == '0) begin
      ses_next.timer_run = 1'b0;
      ses_next.timer_count = '0;
      ses_next.holes_marked = '0;
    end else if (restart || !ses.timer_run) begin
      ses_next.timer_run = 1'b1;
      ses_next.timer_count = period;
      ses_next.timer_mark_end = ses.committed_end;
      ses_next.holes_marked = ses.holes_committed;
    end else if (ses.timer_count != '0) begin
      ses_next.timer_count = ses.timer_count - 1'b1;
    end
  end

endmodule
