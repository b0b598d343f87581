module btw_win_merge
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic            [   NumLines-1:0]                rec_valid,
    input  btw_rec_tok_t    [   NumLines-1:0]                rec,
    input  logic            [   NumLines-1:0]                vrd_valid,
    input  btw_verdict_e    [   NumLines-1:0]                vrd,
    input  logic                                             ses_valid,
    output logic                                             ses_ready,
    input  btw_ses_cmd_t                                     ses_cmd,
    input  logic            [NumSessions-1:0]                lost_request,
    input  logic                                             lost_allowed,
    output logic            [  SlotWidth-1:0]                lost_slot,
    input  logic            [   NumLines-1:0]                frame_open,
    input  logic            [   NumLines-1:0][SlotWidth-1:0] frame_slot,
    input  logic            [   NumLines-1:0]                record_hold,
    output logic            [   NumLines-1:0]                head_valid,
    output btw_win_tok_t    [   NumLines-1:0]                head,
    input  btw_win_offset_t [   NumLines-1:0]                head_offset,
    output btw_win_held_t   [   NumLines-1:0]                held,
    output logic            [  SlotWidth-1:0]                slot_next,
    output btw_win_op_t                                      op
);

  logic        [StampWidth-1:0]                 stamp;
  logic        [  NumLines-1:0][StampWidth-1:0] head_stamp;
  logic        [  NumLines-1:0][StampWidth-1:0] head_age;
  logic        [  NumLines-1:0]                 pop;
  logic        [  NumLines-1:0]                 eligible;
  logic                                         take_token;
  logic                                         take_line;
  logic                                         take_lost;
  btw_win_op_t                                  op_next;

  // line queues
  for (genvar line = 0; line < NumLines; line++) begin : g_line
    btw_win_line_queue u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .rec_valid (rec_valid[line]),
        .rec       (rec[line]),
        .vrd_valid (vrd_valid[line]),
        .vrd       (vrd[line]),
        .stamp     (stamp),
        .pop       (pop[line]),
        .head_valid(head_valid[line]),
        .head      (head[line]),
        .head_stamp(head_stamp[line]),
        .held      (held[line])
    );

    assign head_age[line] = stamp - head_stamp[line];
  end

  // a held line's record waits, and its verdicts still go
  for (genvar line = 0; line < NumLines; line++) begin : g_eligible
    assign eligible[line] = head_valid[line] && !(record_hold[line] && !head[line].is_vrd);
  end

  // oldest token first, line A on a tie
  assign take_token = |eligible;
  assign take_line = eligible[LineB] && (!eligible[LineA] || head_age[LineB] > head_age[LineA]);
  assign pop[LineA] = take_token && !take_line;
  assign pop[LineB] = take_token && take_line;

  // commands and loss declarations use cycles without a token
  assign ses_ready = !take_token;

  // lowest session first, never two declarations back to back
  always_comb begin
    lost_slot = '0;
    for (int s = NumSessions - 1; s >= 0; s--) begin
      if (lost_request[s]) lost_slot = SlotWidth'(s);
    end
  end

  assign take_lost = !take_token && !ses_valid && |lost_request && lost_allowed &&
      op.op != MRG_LOST && !(op.op == MRG_VRD && op.rec.slot == lost_slot);

  always_comb begin
    op_next = '0;
    op_next.op = MRG_NONE;
    if (take_token) begin
      op_next.op = head[take_line].is_vrd ? MRG_VRD : MRG_REC;
      op_next.line = take_line;
      op_next.rec = head[take_line].rec;
      op_next.vrd = head[take_line].vrd;
      op_next.offset = head_offset[take_line];
      // a verdict takes its frame's session, which the op in the slot now
      // may be opening
      if (head[take_line].is_vrd) begin
        op_next.rec.slot = !frame_open[take_line] && op.op == MRG_REC && op.line == take_line ?
            op.rec.slot : frame_slot[take_line];
      end
    end else if (ses_valid) begin
      op_next.op = MRG_SES;
      op_next.ses_kind = ses_cmd.kind;
      op_next.rec.slot = ses_cmd.slot;
      op_next.rec.seq = ses_cmd.first_seq;
    end else if (take_lost) begin
      op_next.op = MRG_LOST;
      op_next.rec.slot = lost_slot;
    end
  end

  assign slot_next = op_next.rec.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= '0;
      op    <= '0;
    end else begin
      stamp <= stamp + 1'b1;
      op    <= op_next;
    end
  end

endmodule
