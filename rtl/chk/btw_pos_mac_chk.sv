module btw_pos_mac_chk
  import btw_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the properties read only some fields of each struct
    input logic                             clk,
    input logic                             rst_n,
    input logic                             fill_valid,
    input btw_win_item_t                    fill_item,
    input logic                             lkp_rsp_valid,
    input logic                             early_valid,
    input btw_op_early_t                    early,
    input logic                             late_valid,
    input btw_op_late_t                     late,
    input logic                             init_busy,
    input logic                             clearing,
    input logic                             grant_fill,
    input logic                             grant_done,
    input logic                             grant_start,
    input logic                             grant_undo,
    input logic                             grant_host,
    input logic                             host_op_valid,
    input logic                             host_op_ready,
    input logic                             hop_start_valid,
    input logic                             start_full,
    input logic                             hop_done_valid,
    input logic                             done_full,
    input logic                             alloc_req,
    input logic                             alloc_ok,
    input logic          [UndoIdxWidth-1:0] alloc_idx,
    input logic          [UndoIdxWidth-1:0] undo_idx,
    input logic          [ UndoEntries-1:0] pending,
    input logic          [ UndoEntries-1:0] failed,
    input logic          [ UndoEntries-1:0] released,
    input logic                             event_overflow,
    input logic                             evt_valid,
    input logic                             evt_overflow
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int ReleaseDelay = PosLatency + LotLatency + 1;

  // one op per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {clearing, grant_fill, grant_done, grant_start, grant_undo, grant_host}
  ))
  else $error("btw_pos_mac_chk: more than one op granted");

  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid == (clearing || grant_fill || grant_done || grant_start || grant_undo
      || grant_host))
  else $error("btw_pos_mac_chk: early_valid disagrees with the grants");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> !(grant_fill || grant_done || grant_start || grant_undo || grant_host))
  else $error("btw_pos_mac_chk: op other than a clear during init");

  assert property (@(posedge clk) disable iff (!rst_n) host_op_ready |-> host_op_valid)
  else $error("btw_pos_mac_chk: host op ready without valid");

  // fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> ##PosLatency late_valid && late.kind == $past(
      early.kind, PosLatency
  ) && late.und == $past(
      early.und, PosLatency
  ))
  else
    $error("btw_pos_mac_chk: late op does not match the op issued %0d cycles before", PosLatency);

  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> $past(
      early_valid, PosLatency
  ))
  else $error("btw_pos_mac_chk: late op without an issued op");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {early_valid, late_valid, host_op_ready, evt_valid, evt_overflow, init_busy}
  ))
  else $error("btw_pos_mac_chk: unknown control output");

  assert property (@(posedge clk) disable iff (!rst_n) early_valid |-> !$isunknown(early.kind))
  else $error("btw_pos_mac_chk: unknown op kind");

  // window items
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_item.kind == WIN_FILL |-> !init_busy)
  else $error("btw_pos_mac_chk: fill during init");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_item.kind == WIN_FILL && fill_item.reject == REJ_NONE |-> lkp_rsp_valid)
  else $error("btw_pos_mac_chk: fill without its lookup response");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> fill_item.kind inside {WIN_FILL, WIN_COMMIT, WIN_ROLLBACK})
  else $error("btw_pos_mac_chk: unknown window item kind");

  // start and done queues, one message in flight at a time
  assert property (@(posedge clk) disable iff (!rst_n) hop_start_valid |-> !start_full)
  else $error("btw_pos_mac_chk: start queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) hop_done_valid |-> !done_full)
  else $error("btw_pos_mac_chk: done queue overflow");

  // a refused event is allowed, but the controller must hear of it
  assert property (@(posedge clk) disable iff (!rst_n) event_overflow |=> evt_overflow)
  else $error("btw_pos_mac_chk: event buffer overflow not reported");

  assert property (@(posedge clk) disable iff (!rst_n) evt_overflow |-> $past(event_overflow))
  else $error("btw_pos_mac_chk: event buffer overflow reported without one");

  // undo pools
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req |-> alloc_ok)
  else $error("btw_pos_mac_chk: undo pool of line %0d overflows", fill_item.line);

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok |-> !pending[alloc_idx] && !failed[alloc_idx] && !released[alloc_idx])
  else $error("btw_pos_mac_chk: undo entry %0d reused before it was seen free", alloc_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok |-> alloc_idx[UndoIdxWidth-1] == fill_item.line)
  else $error("btw_pos_mac_chk: undo entry %0d taken from the other line's pool", alloc_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(released) && (released & ~failed) == '0)
  else $error("btw_pos_mac_chk: release of an entry that has not failed");

  assert property (@(posedge clk) disable iff (!rst_n) (pending & failed) == '0)
  else $error("btw_pos_mac_chk: undo entry both pending and failed");

  assert property (@(posedge clk) disable iff (!rst_n) grant_undo |-> failed[undo_idx])
  else $error("btw_pos_mac_chk: undo op for entry %0d that has not failed", undo_idx);

  // undo ops of the last ReleaseDelay + 1 cycles
  logic [  ReleaseDelay:0] undo_seen;
  logic [UndoIdxWidth-1:0] undo_seen_idx[ReleaseDelay+1];

  always_ff @(posedge clk) begin
    if (!rst_n) undo_seen <= '0;
    else undo_seen <= {undo_seen[ReleaseDelay-1:0], grant_undo};
  end

  always_ff @(posedge clk) begin
    undo_seen_idx[0] <= undo_idx;
    for (int i = 1; i <= ReleaseDelay; i++) undo_seen_idx[i] <= undo_seen_idx[i-1];
  end

  for (genvar i = 0; i < UndoEntries; i++) begin : g_entry
    // an edge right after a one-cycle reset compares with state from before it
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(pending[i]) |-> $past(
        fill_valid && (fill_item.kind inside {WIN_COMMIT, WIN_ROLLBACK}
        && fill_item.line == $unsigned(1'(i / UndoPerLine)) || fill_item.verdict_valid
        && fill_item.verdict_line == $unsigned(1'(i / UndoPerLine)))
    ))
    else $error("btw_pos_mac_chk: entry %0d left pending without its line's verdict", i);

    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(
        failed[i]
    ) |-> undo_seen[ReleaseDelay] && undo_seen_idx[ReleaseDelay] == i)
    else
      $error(
          "btw_pos_mac_chk: failed entry %0d not released %0d cycles after its undo op",
          i,
          ReleaseDelay + 1
      );
  end

endmodule

bind btw_pos_mac btw_pos_mac_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fill_valid     (fill.valid),
    .fill_item      (fill.item),
    .lkp_rsp_valid  (lkp.rsp_valid),
    .early_valid    (op.early_valid),
    .early          (op.early),
    .late_valid     (op.late_valid),
    .late           (op.late),
    .init_busy      (init_busy),
    .clearing       (clearing),
    .grant_fill     (grant_fill),
    .grant_done     (grant_done),
    .grant_start    (grant_start),
    .grant_undo     (grant_undo),
    .grant_host     (grant_host),
    .host_op_valid  (host.op_valid),
    .host_op_ready  (host.op_ready),
    .hop_start_valid(hop_start.valid),
    .start_full     (start_full),
    .hop_done_valid (hop_done.valid),
    .done_full      (done_full),
    .alloc_req      (alloc_req),
    .alloc_ok       (alloc_ok),
    .alloc_idx      (alloc_idx),
    .undo_idx       (undo_idx),
    .pending        (dep.pending),
    .failed         (dep.failed),
    .released       (released),
    .event_overflow (event_overflow),
    .evt_valid      (evt.valid),
    .evt_overflow   (evt.overflow)
);
