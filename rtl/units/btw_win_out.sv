module btw_win_out
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             record_slot,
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
    output btw_win_item_t                    out_item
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
