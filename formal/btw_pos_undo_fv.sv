module btw_pos_undo_fv
  import btw_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       alloc_req,
    input logic                       alloc_line,
    input logic        [UndWidth-1:0] alloc_und,
    input logic signed [QtyWidth-1:0] alloc_qty,
    input logic      [UnitsWidth-1:0] alloc_units,
    input logic                       verdict_valid,
    input logic                       verdict_good,
    input logic                       verdict_line,
    input logic                       undo_grant
);

  localparam int ReleaseDelay = PosLatency + LotLatency + 1;

  logic alloc_ok;
  logic [UndoIdxWidth-1:0] alloc_idx;
  logic undo_valid;
  logic [UndoIdxWidth-1:0] undo_idx;
  logic [UndWidth-1:0] undo_und;
  logic signed [QtyWidth-1:0] undo_qty;
  logic [UnitsWidth-1:0] undo_units;
  logic [UndoEntries-1:0] pending;
  logic [UndoEntries-1:0] failed;
  logic [UndoEntries-1:0][UndWidth-1:0] und;
  logic [UndoEntries-1:0] released;

  btw_pos_undo dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_req    (alloc_req),
      .alloc_line   (alloc_line),
      .alloc_und    (alloc_und),
      .alloc_qty    (alloc_qty),
      .alloc_units  (alloc_units),
      .alloc_ok     (alloc_ok),
      .alloc_idx    (alloc_idx),
      .verdict_valid(verdict_valid),
      .verdict_good (verdict_good),
      .verdict_line (verdict_line),
      .undo_valid   (undo_valid),
      .undo_idx     (undo_idx),
      .undo_und     (undo_und),
      .undo_grant   (undo_grant),
      .undo_qty     (undo_qty),
      .undo_units   (undo_units),
      .pending      (pending),
      .failed       (failed),
      .und          (und),
      .released     (released)
  );

  // the run starts in reset
  logic started = 1'b0;
  logic was_reset;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    was_reset <= !rst_n;
  end

  assume property (@(posedge clk) started || !rst_n);

  // the arbiter grants only an undo op that is requested
  assume property (@(posedge clk) !undo_grant || undo_valid);

  // pool occupancy
  typedef logic [NumLines-1:0][UndoPerLine-1:0] pools_t;

  pools_t busy;
  logic line_full;
  logic [UndoPerLine-1:0] alloc_pool;

  assign busy = pools_t'(pending | failed);
  assign line_full = &busy[alloc_line];
  assign alloc_pool = busy[alloc_idx[UndoIdxWidth-1]];

  // an allocation is refused only when every entry of the line's pool is held
  assert property (@(posedge clk) !rst_n || alloc_ok == (alloc_req && !line_full));

  // it takes a free entry of its own line, never one being released
  assert property (@(posedge clk) !rst_n || !alloc_ok || alloc_idx[UndoIdxWidth-1] == alloc_line);
  assert property (@(posedge clk) !rst_n || !alloc_ok
      || !alloc_pool[alloc_idx[UndoIdxWidth-2:0]]);
  assert property (@(posedge clk) !rst_n || !alloc_ok || !released[alloc_idx]);

  // entry states
  assert property (@(posedge clk) !rst_n || (pending & failed) == '0);
  assert property (@(posedge clk) !rst_n || (released & (released - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || (released & ~failed) == '0);
  assert property (@(posedge clk) !rst_n || !undo_grant || failed[undo_idx]);
  assert property (@(posedge clk) !rst_n || (dut.due & ~failed) == '0);

  // An entry leaves pending only on its own line's verdict, and leaves
  // failed only when released.
  for (genvar i = 0; i < UndoEntries; i++) begin : g_entry
    localparam logic Line = i / UndoPerLine;

    assert property (@(posedge clk) !rst_n || was_reset || !$past(pending[i]) || pending[i]
        || $past(verdict_valid && verdict_line == Line));
    assert property (@(posedge clk) !rst_n || was_reset || !$past(failed[i]) || failed[i]
        || $past(released[i]));
  end

  // a release comes exactly ReleaseDelay cycles after the entry's undo op
  logic [ReleaseDelay-1:0] grant_seen;
  logic [ReleaseDelay-1:0][UndoIdxWidth-1:0] grant_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) grant_seen <= '0;
    else grant_seen <= {grant_seen[ReleaseDelay-2:0], undo_grant};
  end

  always_ff @(posedge clk) grant_idx <= {grant_idx[ReleaseDelay-2:0], undo_idx};

  assert property (@(posedge clk) !rst_n || (released != '0) == grant_seen[ReleaseDelay-1]);
  assert property (@(posedge clk) !rst_n || !grant_seen[ReleaseDelay-1]
      || released[grant_idx[ReleaseDelay-1]]);

  // Every undo op in flight holds a distinct failed entry that owes nothing
  // more. These invariants let induction start from any state.
  assert property (@(posedge clk) !rst_n || dut.release_valid == grant_seen);

  for (genvar s = 0; s < ReleaseDelay; s++) begin : g_stage
    assert property (@(posedge clk) !rst_n || !grant_seen[s]
        || failed[grant_idx[s]] && !dut.due[grant_idx[s]]);

    for (genvar t = s + 1; t < ReleaseDelay; t++) begin : g_other
      assert property (@(posedge clk) !rst_n || !grant_seen[s] || !grant_seen[t]
          || grant_idx[s] != grant_idx[t]);
    end
  end

  // reachability
  logic [UndoEntries-1:0] released_last;

  always_ff @(posedge clk) released_last <= rst_n ? released : '0;

  cover property (@(posedge clk) rst_n && alloc_req && !alloc_ok);
  cover property (@(posedge clk) rst_n && !was_reset && alloc_ok && released_last[alloc_idx]);

endmodule
