module btw_win_out
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             record_slot,
    input  logic                             verdict_slot,
    input  logic                             slot_line,
    input  logic                             fill_push,
    input  btw_win_item_t                    fill_item,
    input  logic                             park_push,
    input  logic                             park_line,
    input  btw_win_copy_t                    park_index,
    input  logic                             verdict_push,
    input  btw_win_item_t                    verdict_item,
    input  btw_win_copies_t                  replay,
    input  btw_win_copies_t                  replay_open,
    output btw_win_copies_t [  NumLines-1:0] replay_free,
    output logic                             replay_lookup,
    output logic            [OptIdWidth-1:0] replay_opt_id,
    output logic                             out_valid,
    output btw_win_item_t                    out_item,
    output logic            [  NumLines-1:0] record_hold
);

  localparam int CopyAddrWidth = $clog2(NumLines * ParkPerLine);

  // verdicts and their replays wait here in decision order
  logic            defer_push;
  btw_win_defer_t  defer_in;
  logic            defer_pop;
  btw_win_defer_t  defer_head;
  logic            defer_empty;
  logic            head_verdict_sent;
  btw_win_copies_t head_replays_sent;
  logic            head_verdict_left;
  btw_win_copies_t head_replays_left;
  btw_win_copy_t   head_copy;
  logic            head_replay_line;
  btw_win_item_t   head_verdict;

  // the next deferred item, ready for a cycle without a record
  logic            next_valid;
  logic            next_replay;
  btw_win_item_t   next_verdict;
  logic            next_line;
  logic            next_pending;
  logic            next_take;
  logic            next_load;
  btw_win_item_t   next_item;
  btw_win_item_t   copy_item;
  logic            bypass;
  logic            ride;
  btw_win_item_t   fill_with_verdict;
  logic            direct;
  btw_win_copy_t   first_copy;
  btw_win_copies_t queued_replay;
  logic            load;
  logic            load_replay;
  logic            load_line;
  btw_win_copy_t   load_copy;
  logic            load_pending;

  logic            stage_valid;
  btw_win_item_t   stage_item;

  // Queued behind earlier items, a verdict goes in whole. Straight to the
  // output, only its replays are queued.
  assign bypass = verdict_push && defer_empty && !next_valid;

  // the first replay of a verdict that goes straight out is read at once,
  // so that it can follow in the next cycle
  always_comb begin
    first_copy = '0;
    for (int e = ParkPerLine - 1; e >= 0; e--) begin
      if (replay[e]) first_copy = ParkIdxWidth'(e);
    end
  end

  assign direct = bypass && replay != '0;
  assign queued_replay = direct ? replay & ~(ParkPerLine'(1) << first_copy) : replay;
  assign defer_push = verdict_push && (!bypass || queued_replay != '0);

  always_comb begin
    defer_in = '0;
    defer_in.verdict = !bypass;
    defer_in.kind = verdict_item.kind;
    defer_in.line = verdict_item.line;
    defer_in.slot = verdict_item.slot;
    defer_in.replay = queued_replay;
    defer_in.replay_open = replay_open;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  btw_fifo #(
      .Width($bits(btw_win_defer_t)),
      .Depth(VerdictQueueDepth)
  ) u_defer_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (defer_push),
      .push_data(defer_in),
      .full     (),
      .pop      (defer_pop),
      .pop_data (defer_head),
      .empty    (defer_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_verdict_left = !defer_empty && defer_head.verdict && !head_verdict_sent;
  assign head_replays_left = defer_empty ? '0 : defer_head.replay & ~head_replays_sent;
  assign head_replay_line  = !defer_head.line;

  always_comb begin
    head_copy = '0;
    for (int e = ParkPerLine - 1; e >= 0; e--) begin
      if (head_replays_left[e]) head_copy = ParkIdxWidth'(e);
    end
  end

  // the head's verdict first, then its replays one at a time
  // a verdict in a record's cycle travels with that record's fill, so only
  // replays wait for a cycle without a record
  assign next_take = next_valid && (!record_slot || !next_replay);
  assign ride = record_slot && next_valid && !next_replay;
  assign next_load = (!next_valid || next_take) && !defer_empty;
  assign defer_pop = next_load &&
      (head_verdict_left ? head_replays_left == '0 :
                           (head_replays_left & ~(ParkPerLine'(1) << head_copy)) == '0);

  assign load = next_load || direct;
  assign load_replay = direct || !head_verdict_left;
  assign load_line = direct ? !verdict_item.line : head_replay_line;
  assign load_copy = direct ? first_copy : head_copy;
  assign load_pending = direct ? replay_open[first_copy] : defer_head.replay_open[head_copy];

  always_comb begin
    replay_free = '0;
    if (load && load_replay) replay_free[load_line][load_copy] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_verdict_sent <= 1'b0;
      head_replays_sent <= '0;
      next_valid        <= 1'b0;
      next_replay       <= 1'b0;
    end else begin
      if (defer_pop) begin
        head_verdict_sent <= 1'b0;
        head_replays_sent <= '0;
      end else if (next_load && head_verdict_left) begin
        head_verdict_sent <= 1'b1;
      end else if (next_load) begin
        head_replays_sent[head_copy] <= 1'b1;
      end
      if (load) begin
        next_valid  <= 1'b1;
        next_replay <= load_replay;
      end else if (next_take) begin
        next_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    head_verdict = '0;
    head_verdict.kind = defer_head.kind;
    head_verdict.line = defer_head.line;
    head_verdict.slot = defer_head.slot;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      next_verdict <= head_verdict;
      next_line    <= load_line;
      next_pending <= load_pending;
    end
  end

  // copies are stored as their fills when parked and read back for a replay
  btw_ram_1r1w #(
      .Depth(NumLines * ParkPerLine),
      .Width($bits(btw_win_item_t))
  ) u_copies (
      .clk    (clk),
      .rd_en  (load && load_replay),
      .rd_addr({load_line, load_copy}),
      .rd_data(copy_item),
      .wr_en  (park_push),
      .wr_addr(CopyAddrWidth'({park_line, park_index})),
      .wr_data(fill_item)
  );

  always_comb begin
    next_item = next_verdict;
    if (next_replay) begin
      next_item = copy_item;
      next_item.kind = WIN_FILL;
      next_item.line = next_line;
      next_item.pending = next_pending;
      next_item.replay = 1'b1;
    end
  end

  // a replay's lookup is issued as it leaves, so its answer meets it at the
  // output like a live record's
  assign replay_lookup = next_take && next_replay;
  assign replay_opt_id = copy_item.opt_id;

  always_comb begin
    fill_with_verdict = fill_item;
    fill_with_verdict.verdict_valid = ride;
    fill_with_verdict.verdict_good = ride && next_verdict.kind == WIN_COMMIT;
    fill_with_verdict.verdict_line = ride && next_verdict.line;
  end

  // Verdict-order interlock. A line's record in the merge slot of the next
  // cycle is in order when every verdict of its line decided before it has
  // been sent by then, the last one possibly travelling with the record's
  // fill. Verdicts that went straight out or sit in the next register are
  // sent in this cycle (a verdict there never waits). What can remain are
  // the verdicts queued in the deferred queue: the record may go when there
  // is none, or when the only one is the queue's head verdict and the next
  // register is free to load it in this cycle, so that it travels with the
  // record. A verdict of the line in the merge slot now that cannot go
  // straight out is queued, and holds the line as well. Everything here is
  // kept in flops a cycle ahead, so that the hold is a few gates from them.
  localparam int DeferPtrWidth = $clog2(VerdictQueueDepth);
  localparam int LineVrdWidth = $clog2(VerdictQueueDepth + 1);

  logic [VerdictQueueDepth-1:0]                    shadow_verdict;
  logic [VerdictQueueDepth-1:0]                    shadow_line;
  logic [    DeferPtrWidth-1:0]                    shadow_head;
  logic [    DeferPtrWidth-1:0]                    shadow_tail;
  logic [     LineVrdWidth-1:0]                    shadow_count;
  logic [     LineVrdWidth-1:0]                    shadow_count_next;
  logic [     NumLines-1:0][LineVrdWidth-1:0]      queued_vrd;
  logic [     NumLines-1:0][LineVrdWidth-1:0]      queued_vrd_next;
  logic [     NumLines-1:0]                        none_queued_q;
  logic [     NumLines-1:0]                        one_queued_q;
  logic [     NumLines-1:0]                        head_vrd_q;
  logic                                            busy_q;
  logic                                            next_replay_q;
  logic                                            first_verdict;
  logic                                            first_line;
  logic                                            sent_next;
  logic                                            next_valid_next;
  logic                                            next_replay_next;

  // verdict bit and line of each deferred entry, beside the queue
  always_ff @(posedge clk) begin
    if (defer_push) begin
      shadow_verdict[shadow_tail] <= defer_in.verdict;
      shadow_line[shadow_tail]    <= defer_in.line;
    end
  end

  assign shadow_count_next = shadow_count + LineVrdWidth'(defer_push) - LineVrdWidth'(defer_pop);

  // the head entry after this cycle
  always_comb begin
    logic [DeferPtrWidth-1:0] ptr;
    logic                     from_queue;
    ptr = defer_pop ? shadow_head + 1'b1 : shadow_head;
    from_queue = defer_pop ? shadow_count >= LineVrdWidth'(2) : shadow_count != '0;
    first_verdict = from_queue ? shadow_verdict[ptr] : defer_in.verdict;
    first_line = from_queue ? shadow_line[ptr] : defer_in.line;
  end

  assign sent_next = defer_pop ? 1'b0 : next_load && head_verdict_left ? 1'b1 : head_verdict_sent;
  assign next_valid_next = load || (next_valid && !next_take);
  assign next_replay_next = load ? load_replay : next_replay;

  // verdicts of each line queued and not yet loaded into the next register
  for (genvar x = 0; x < NumLines; x++) begin : g_queued
    assign queued_vrd_next[x] = queued_vrd[x] +
        LineVrdWidth'(defer_push && defer_in.verdict && defer_in.line == x[0]) -
        LineVrdWidth'(next_load && head_verdict_left && defer_head.line == x[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head   <= '0;
      shadow_tail   <= '0;
      shadow_count  <= '0;
      queued_vrd    <= '0;
      none_queued_q <= '1;
      one_queued_q  <= '0;
      head_vrd_q    <= '0;
      busy_q        <= 1'b0;
      next_replay_q <= 1'b0;
    end else begin
      shadow_head  <= shadow_head + DeferPtrWidth'(defer_pop);
      shadow_tail  <= shadow_tail + DeferPtrWidth'(defer_push);
      shadow_count <= shadow_count_next;
      queued_vrd   <= queued_vrd_next;
      for (int x = 0; x < NumLines; x++) begin
        none_queued_q[x] <= queued_vrd_next[x] == '0;
        one_queued_q[x]  <= queued_vrd_next[x] == LineVrdWidth'(1);
        head_vrd_q[x]    <= shadow_count_next != '0 && first_verdict && !sent_next &&
            first_line == x[0];
      end
      busy_q        <= shadow_count_next != '0 || next_valid_next;
      next_replay_q <= next_valid_next && next_replay_next;
    end
  end

  for (genvar x = 0; x < NumLines; x++) begin : g_hold
    assign record_hold[x] =
        !(none_queued_q[x] || (one_queued_q[x] && head_vrd_q[x] && !(next_replay_q && record_slot)))
        || (verdict_slot && slot_line == x[0] && busy_q);
  end

  // records keep their slot, and deferred items use the others
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= record_slot ? fill_push || ride : next_valid || bypass;
      out_valid   <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_item <= record_slot && fill_push ? fill_with_verdict : next_valid ? next_item : verdict_item;
    out_item <= stage_item;
  end

endmodule
