module btw_seq_win
  import btw_pkg::*;
  import btw_win_pkg::*;
#(
    parameter bit LineBEnable = 1'b1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           btw_rec_if.win                          rec_a,
           btw_rec_if.win                          rec_b,
           btw_ses_if.win                          ses,
    input  logic          [GapTimerWidth-1:0]      gap_timer,
           btw_lkp_if.win                          lkp,
           btw_win_if.win                          fill,
    output logic                                   gap_inhibit,
    output logic          [  NumSessions-1:0][1:0] session_state,
           btw_evt_if.src                          evt,
    output logic          [  WinCounters-1:0]      cnt_inc
);

  logic            [   NumLines-1:0]                rec_valid;
  btw_rec_tok_t    [   NumLines-1:0]                rec;
  logic            [   NumLines-1:0]                vrd_valid;
  btw_verdict_e    [   NumLines-1:0]                vrd;
  logic            [   NumLines-1:0]                head_valid;
  btw_win_tok_t    [   NumLines-1:0]                head;
  btw_win_offset_t [   NumLines-1:0]                head_offset;
  btw_win_held_t   [   NumLines-1:0]                held;
  logic            [   NumLines-1:0]                record_hold;
  // verilator lint_off UNUSEDSIGNAL
  // read by the testbench's cover points
  logic            [   NumLines-1:0]                record_held;
  // verilator lint_on UNUSEDSIGNAL
  logic            [NumSessions-1:0]                lost_request;
  logic                                             lost_allowed;
  logic            [  SlotWidth-1:0]                lost_slot;
  logic            [  SlotWidth-1:0]                slot_next;
  logic            [   NumLines-1:0]                frame_open;
  logic            [   NumLines-1:0][SlotWidth-1:0] frame_slot;
  btw_win_op_t                                      op;
  btw_win_result_t                                  result;
  btw_reject_e                                      reject;
  btw_win_item_t                                    fill_item;
  btw_win_item_t                                    verdict_item;
  btw_win_copy_t                                    park_index;
  btw_win_copies_t                                  replay;
  btw_win_copies_t                                  replay_open;
  btw_win_copies_t [   NumLines-1:0]                replay_free;
  logic                                             replay_lookup;
  logic            [ OptIdWidth-1:0]                replay_opt_id;

  // The verdict-order interlock: a line's records wait in its line queue
  // while a verdict of that line decided before them could not be sent by
  // the time their fill leaves. The deferred queue's state decides it, from
  // flops and the op register only.

  // cycles in which a line's record waits on the interlock
  for (genvar line = 0; line < NumLines; line++) begin : g_held
    assign record_held[line] = record_hold[line] && head_valid[line] && !head[line].is_vrd;
  end

  // line inputs, without line B in the slim build
  assign rec_valid[LineA] = rec_a.rec_valid;
  assign rec[LineA] = rec_a.rec;
  assign vrd_valid[LineA] = rec_a.vrd_valid;
  assign vrd[LineA] = rec_a.vrd;
  assign rec_valid[LineB] = LineBEnable && rec_b.rec_valid;
  assign rec[LineB] = rec_b.rec;
  assign vrd_valid[LineB] = LineBEnable && rec_b.vrd_valid;
  assign vrd[LineB] = rec_b.vrd;

  btw_win_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .rec_valid   (rec_valid),
      .rec         (rec),
      .vrd_valid   (vrd_valid),
      .vrd         (vrd),
      .ses_valid   (ses.valid),
      .ses_ready   (ses.ready),
      .ses_cmd     (ses.cmd),
      .lost_request(lost_request),
      .lost_allowed(lost_allowed),
      .lost_slot   (lost_slot),
      .slot_next   (slot_next),
      .frame_open  (frame_open),
      .frame_slot  (frame_slot),
      .record_hold (record_hold),
      .head_valid  (head_valid),
      .head        (head),
      .head_offset (head_offset),
      .held        (held),
      .op          (op)
  );

  btw_win_core u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .op           (op),
      .gap_timer    (gap_timer),
      .head_valid   (head_valid),
      .head         (head),
      .head_offset  (head_offset),
      .held         (held),
      .record_hold  (record_hold),
      .lost_slot    (lost_slot),
      .slot_next    (slot_next),
      .frame_open   (frame_open),
      .frame_slot   (frame_slot),
      .lost_request (lost_request),
      .result       (result),
      .park_index   (park_index),
      .replay       (replay),
      .replay_open  (replay_open),
      .replay_free  (replay_free),
      .gap_inhibit  (gap_inhibit),
      .session_state(session_state)
  );

  // every record in the merge slot is looked up, and replays use the port
  // in other cycles
  assign lkp.req_valid  = op.op == MRG_REC || replay_lookup;
  assign lkp.req_opt_id = op.op == MRG_REC ? op.rec.opt_id_raw[OptIdWidth-1:0] : replay_opt_id;

  // record checks, in order of precedence
  always_comb begin
    if (op.rec.opt_id_raw >= 32'(NumOptions)) reject = REJ_OPT_ID;
    else if (op.rec.side_raw > 8'd1) reject = REJ_SIDE;
    else if (op.rec.qty_raw == '0 || op.rec.qty_raw > 32'(QtyMax)) reject = REJ_QTY;
    else reject = REJ_NONE;
  end

  always_comb begin
    fill_item = '0;
    fill_item.kind = WIN_FILL;
    fill_item.line = op.line;
    fill_item.pending = 1'b1;
    fill_item.slot = op.rec.slot;
    fill_item.seq = op.rec.seq;
    fill_item.opt_id = op.rec.opt_id_raw[OptIdWidth-1:0];
    fill_item.sell = op.rec.side_raw[0];
    fill_item.qty = op.rec.qty_raw[QtyMagWidth-1:0];
    fill_item.reject = reject;
    fill_item.opt_id_low = op.rec.opt_id_raw[15:0];
    fill_item.side_raw = op.rec.side_raw;
    fill_item.qty_low = op.rec.qty_raw[23:0];

    verdict_item = '0;
    verdict_item.kind = result.verdict_good ? WIN_COMMIT : WIN_ROLLBACK;
    verdict_item.line = op.line;
    verdict_item.slot = result.slot;
  end

  btw_win_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .record_slot  (op.op == MRG_REC),
      .verdict_slot (op.op == MRG_VRD),
      .slot_line    (op.line),
      .fill_push    (result.accept),
      .fill_item    (fill_item),
      .park_push    (result.park),
      .park_line    (op.line),
      .park_index   (park_index),
      .verdict_push (result.verdict),
      .verdict_item (verdict_item),
      .replay       (replay),
      .replay_open  (replay_open),
      .replay_free  (replay_free),
      .replay_lookup(replay_lookup),
      .replay_opt_id(replay_opt_id),
      .out_valid    (fill.valid),
      .out_item     (fill.item),
      .record_hold  (record_hold)
  );

  btw_win_evq u_evq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (result.event_valid),
      .events       (result.events),
      .room_for_lost(lost_allowed),
      .evt_valid    (evt.valid),
      .evt_data     (evt.event_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc[CNT_WIN_ACCEPTED]  <= result.accept;
      cnt_inc[CNT_WIN_DUPLICATE] <= result.duplicate;
      cnt_inc[CNT_WIN_PARKED]    <= result.park;
      cnt_inc[CNT_WIN_REPLAYED]  <= replay_lookup;
      cnt_inc[CNT_WIN_LOST]      <= result.lost;
      cnt_inc[CNT_WIN_STALE]     <= result.stale_set;
      cnt_inc[CNT_WIN_DISABLED]  <= result.disabled;
    end
  end

endmodule
