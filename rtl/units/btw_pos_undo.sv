module btw_pos_undo
  import btw_pkg::*;
#(
    localparam int LogWidth = QtyWidth + UnitsWidth
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // allocation by a pending fill at issue
    input  logic                                         alloc_req,
    input  logic                                         alloc_line,
    input  logic        [    UndWidth-1:0]               alloc_und,
    input  logic signed [    QtyWidth-1:0]               alloc_qty,
    input  logic        [  UnitsWidth-1:0]               alloc_units,
    output logic                                         alloc_ok,
    output logic        [UndoIdxWidth-1:0]               alloc_idx,
    // verdict actions
    input  logic                                         verdict_valid,
    input  logic                                         verdict_good,
    input  logic                                         verdict_line,
    // undo ops
    output logic                                         undo_valid,
    output logic        [UndoIdxWidth-1:0]               undo_idx,
    output logic        [    UndWidth-1:0]               undo_und,
    input  logic                                         undo_grant,
    output logic signed [    QtyWidth-1:0]               undo_qty,
    output logic        [  UnitsWidth-1:0]               undo_units,
    // entry state
    output logic        [ UndoEntries-1:0]               pending,
    output logic        [ UndoEntries-1:0]               failed,
    output logic        [ UndoEntries-1:0][UndWidth-1:0] und,
    output logic        [ UndoEntries-1:0]               released
);

  localparam int ReleaseDelay = PosLatency + LotLatency + 1;
  localparam int PoolIdxWidth = $clog2(UndoPerLine);

  // allocation, lowest free entry of the line's pool
  typedef logic [NumLines-1:0][UndoPerLine-1:0] pools_t;

  pools_t busy;
  logic [UndoPerLine-1:0] pool_free;
  logic [PoolIdxWidth-1:0] pool_slot;

  assign busy = pools_t'(pending | failed);
  assign pool_free = ~busy[alloc_line];

  always_comb begin
    pool_slot = '0;
    for (int i = UndoPerLine - 1; i >= 0; i--) begin
      if (pool_free[i]) pool_slot = $unsigned(PoolIdxWidth'(i));
    end
  end

  assign alloc_ok  = alloc_req && pool_free != '0;
  assign alloc_idx = {alloc_line, pool_slot};

  // undo candidate, lowest entry still owing its undo op
  logic [UndoEntries-1:0] due;

  always_comb begin
    undo_idx = '0;
    for (int i = UndoEntries - 1; i >= 0; i--) begin
      if (due[i]) undo_idx = $unsigned(UndoIdxWidth'(i));
    end
  end

  assign undo_valid = due != '0;
  assign undo_und   = und[undo_idx];

  // Each undo op keeps its entry failed until the op's decision has reached
  // the order queue, so an order started in between still sees the failure.
  logic [ReleaseDelay-1:0] release_valid;
  logic [UndoIdxWidth-1:0] release_idx[ReleaseDelay];

  always_ff @(posedge clk) begin
    if (!rst_n) release_valid <= '0;
    else release_valid <= {release_valid[ReleaseDelay-2:0], undo_grant};
  end

  always_ff @(posedge clk) begin
    release_idx[0] <= undo_idx;
    for (int i = 1; i < ReleaseDelay; i++) release_idx[i] <= release_idx[i-1];
  end

  always_comb begin
    released = '0;
    if (release_valid[ReleaseDelay-1]) released[release_idx[ReleaseDelay-1]] = 1'b1;
  end

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      failed  <= '0;
      due     <= '0;
      und     <= '0;
    end else begin
      for (int i = 0; i < UndoEntries; i++) begin
        if (verdict_valid && i / UndoPerLine == int'(verdict_line) && pending[i]) begin
          pending[i] <= 1'b0;
          failed[i]  <= !verdict_good;
          due[i]     <= !verdict_good;
        end
        if (released[i]) failed[i] <= 1'b0;
      end
      if (undo_grant) due[undo_idx] <= 1'b0;
      if (alloc_ok) begin
        pending[alloc_idx] <= 1'b1;
        und[alloc_idx]     <= alloc_und;
      end
    end
  end

  // logged operands, stored negated so that the undo multiplies to -c
  logic [LogWidth-1:0] log_rdata;

  btw_ram_1r1w #(
      .Depth(UndoEntries),
      .Width(LogWidth)
  ) u_log (
      .clk    (clk),
      .rd_en  (undo_grant),
      .rd_addr(undo_idx),
      .rd_data(log_rdata),
      .wr_en  (alloc_ok),
      .wr_addr(alloc_idx),
      .wr_data({-alloc_qty, alloc_units})
  );

  assign {undo_qty, undo_units} = log_rdata;

endmodule
