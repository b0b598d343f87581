module btw_win_early_chk
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             gap_inhibit,
    input btw_win_op_e                                      op_kind,
    input logic                                             accept,
    input logic                                             any_reason,
    input btw_win_ses_t   [NumSessions-1:0]                 ses,
    input btw_win_frame_t [   NumLines-1:0]                 frame,
    input logic                                             take_token,
    input logic                                             take_line,
    input logic           [   NumLines-1:0][StampWidth-1:0] head_age,
    input logic           [   NumLines-1:0]                 record_hold
);

  logic                  reason_now;
  logic                  clears;
  logic [StampWidth-1:0] waited;
  logic                  waited_on_hold;
  logic [  NumLines-1:0] hold_seen;

  // reasons in the state before the op in the merge slot
  always_comb begin
    reason_now = frame[LineA].beyond || frame[LineB].beyond;
    for (int s = 0; s < NumSessions; s++) begin
      reason_now |= ses[s].enabled && (ses[s].holes != '0 || ses[s].stale);
    end
  end

  // the record in the merge slot fills the last hole and leaves no reason
  assign clears = op_kind == MRG_REC && accept && reason_now && !any_reason;

  // merge slots the op in the slot waited after its arrival
  always_ff @(posedge clk) begin
    if (!rst_n) waited <= '0;
    else waited <= take_token ? head_age[take_line] : '0;
  end

  // a line held by the interlock since its head token was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen      <= '0;
      waited_on_hold <= 1'b0;
    end else begin
      for (int line = 0; line < NumLines; line++) begin
        if (take_token && int'(take_line) == line) hold_seen[line] <= record_hold[line];
        else hold_seen[line] <= hold_seen[line] || record_hold[line];
      end
      waited_on_hold <= take_token && (hold_seen[take_line] || record_hold[take_line]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // down while a hole, a stale session or a record beyond the window
  // remains only when the record that clears the last of them is in the
  // merge slot in this cycle or the next
  a_inhibit_exact :
  assert property ($past(!gap_inhibit && reason_now) |-> $past(clears) || clears);

  // down 2 cycles after the clearing record reached the window, which a
  // record taken on arrival meets without an early release. A record held
  // by the interlock may release it later.
  a_resume_one_wait :
  assert property (clears && waited == StampWidth'(1) && !waited_on_hold |-> !gap_inhibit);

  // Only the first held token is predicted, which holds the figure above
  // because at the ports a record waits at most one merge slot. A line held
  // by the interlock is exempt.
  a_record_one_wait :
  assert property (op_kind == MRG_REC && !waited_on_hold |-> waited <= StampWidth'(1));

endmodule

bind btw_seq_win btw_win_early_chk u_win_early_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .gap_inhibit(gap_inhibit),
    .op_kind    (op.op),
    .accept     (result.accept),
    .any_reason (u_core.any_reason),
    .ses        (u_core.ses_q),
    .frame      (u_core.frame_q),
    .take_token (u_merge.take_token),
    .take_line  (u_merge.take_line),
    .head_age   (u_merge.head_age),
    .record_hold(record_hold)
);
