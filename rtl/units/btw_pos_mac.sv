module btw_pos_mac
  import btw_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           btw_win_if.pos          fill,
           btw_lkp_if.pos          lkp,
           btw_host_if.pos         host,
           btw_hop_if.pos          hop_start,
           btw_hop_if.pos          hop_done,
           btw_op_if.pos           op,
           btw_dep_if.pos          dep,
           btw_evt_if.buffered_src evt,
    output logic                   init_busy,
    output logic                   corr_inc,
    output logic                   uncorr_inc,
    output logic                   rejected_inc,
    output logic                   undone_inc
);

  localparam int HedgeOpBits = $bits(btw_hedge_op_t);
  localparam int HopDepth = 4;
  localparam int HopCountWidth = $clog2(HopDepth + 1);
  localparam int EventInputs = 2;
  localparam int EventDepth = 16;
  localparam logic [UndWidth-1:0] LastUnd = $unsigned(UndWidth'(NumUnderlyings - 1));

  // post-reset clear, starting one cycle after reset so that no op issues during it
  logic clearing;
  logic [UndWidth-1:0] clear_und;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      clearing  <= 1'b0;
      clear_und <= '0;
    end else if (clearing) begin
      clear_und <= clear_und + 1'b1;
      if (clear_und == LastUnd) begin
        clearing  <= 1'b0;
        init_busy <= 1'b0;
      end
    end else if (init_busy) begin
      clearing <= 1'b1;
    end
  end

  // window items
  // verilator lint_off UNUSEDSIGNAL
  // the replay flag only matters to the window
  btw_win_item_t item;
  // verilator lint_on UNUSEDSIGNAL
  logic fill_item;
  logic verdict_item;
  logic verdict_good;
  logic verdict_line;
  btw_reject_e reject;
  logic fill_op;
  logic fill_rejected;

  assign item = fill.item;
  assign fill_item = fill.valid && item.kind == WIN_FILL;
  assign verdict_item = fill.valid && (item.kind inside {WIN_COMMIT, WIN_ROLLBACK} ||
      item.verdict_valid);
  assign verdict_good = item.verdict_valid ? item.verdict_good : item.kind == WIN_COMMIT;
  assign verdict_line = item.verdict_valid ? item.verdict_line : item.line;

  // the index code decides before the valid bit it protects
  always_comb begin
    if (item.reject != REJ_NONE) reject = item.reject;
    else if (lkp.rsp.index_err) reject = REJ_OPT_UND_ECC;
    else if (!lkp.rsp.entry.index.valid) reject = REJ_OPT_INVALID;
    else if (lkp.rsp.units_err) reject = REJ_OPT_DATA_ECC;
    else reject = REJ_NONE;
  end

  // a fill whose units are lost still passes, so the lot unit freezes its underlying
  assign fill_op = fill_item && reject inside {REJ_NONE, REJ_OPT_DATA_ECC};
  assign fill_rejected = fill_item && reject != REJ_NONE;

  // start and done messages
  btw_hedge_op_t start_head;
  btw_hedge_op_t done_head;
  logic start_empty;
  logic done_empty;
  // verilator lint_off UNUSEDSIGNAL
  // the arbiter needs only empty, and full goes to the bound checker
  logic start_full;
  logic done_full;
  logic [HopCountWidth-1:0] start_count;
  logic [HopCountWidth-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL
  logic grant_start;
  logic grant_done;
  logic grant_fill;
  logic grant_host;

  btw_fifo #(
      .Width(HedgeOpBits),
      .Depth(HopDepth)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hop_done.valid),
      .push_data(hop_done.op),
      .full     (done_full),
      .pop      (grant_done),
      .pop_data (done_head),
      .empty    (done_empty),
      .count    (done_count)
  );

  btw_fifo #(
      .Width(HedgeOpBits),
      .Depth(HopDepth)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hop_start.valid),
      .push_data(hop_start.op),
      .full     (start_full),
      .pop      (grant_start),
      .pop_data (start_head),
      .empty    (start_empty),
      .count    (start_count)
  );

  // undo log
  logic alloc_req;
  logic undo_valid;
  // verilator lint_off UNUSEDSIGNAL
  // pool state for the bound checker
  logic alloc_ok;
  logic [UndoIdxWidth-1:0] alloc_idx;
  logic [UndoIdxWidth-1:0] undo_idx;
  logic [UndoEntries-1:0] released;
  // verilator lint_on UNUSEDSIGNAL
  logic [UndWidth-1:0] undo_und;
  logic grant_undo;
  logic signed [QtyWidth-1:0] undo_qty;
  logic [UnitsWidth-1:0] undo_units;
  logic signed [QtyWidth-1:0] fill_qty;

  assign fill_qty  = item.sell ? -$signed(QtyWidth'(item.qty)) : $signed(QtyWidth'(item.qty));
  assign alloc_req = grant_fill && reject == REJ_NONE && item.pending;

  btw_pos_undo u_undo (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_req    (alloc_req),
      .alloc_line   (item.line),
      .alloc_und    (lkp.rsp.entry.index.und),
      .alloc_qty    (fill_qty),
      .alloc_units  (lkp.rsp.entry.hedge_units),
      .alloc_ok     (alloc_ok),
      .alloc_idx    (alloc_idx),
      .verdict_valid(verdict_item),
      .verdict_good (verdict_good),
      .verdict_line (verdict_line),
      .undo_valid   (undo_valid),
      .undo_idx     (undo_idx),
      .undo_und     (undo_und),
      .undo_grant   (grant_undo),
      .undo_qty     (undo_qty),
      .undo_units   (undo_units),
      .pending      (dep.pending),
      .failed       (dep.failed),
      .und          (dep.und),
      .released     (released)
  );

  // arbiter: fill, commit or abort, start, undo, host
  assign grant_fill = !init_busy && fill_op;
  assign grant_done = !init_busy && !fill_op && !done_empty;
  assign grant_start = !init_busy && !fill_op && done_empty && !start_empty;
  assign grant_undo = !init_busy && !fill_op && done_empty && start_empty && undo_valid;
  assign grant_host  = !init_busy && !fill_op && done_empty && start_empty && !undo_valid
      && host.op_valid;

  assign host.op_ready = grant_host;

  logic issue_valid;
  btw_op_kind_e issue_kind;
  logic [UndWidth-1:0] issue_und;
  logic signed [ResidualWidth-1:0] issue_value;
  logic signed [NetHedgeWidth-1:0] issue_net_hedge;

  assign issue_valid = clearing || grant_fill || grant_done || grant_start || grant_undo
      || grant_host;

  always_comb begin
    issue_kind = OP_NONE;
    issue_und = '0;
    issue_value = '0;
    issue_net_hedge = '0;
    if (clearing) begin
      issue_kind = OP_CLEAR;
      issue_und  = clear_und;
    end else if (grant_fill) begin
      issue_kind = OP_FILL;
      issue_und  = lkp.rsp.entry.index.und;
    end else if (grant_done) begin
      issue_kind  = done_head.kind;
      issue_und   = done_head.und;
      issue_value = ResidualWidth'($signed(done_head.amount));
    end else if (grant_start) begin
      issue_kind  = start_head.kind;
      issue_und   = start_head.und;
      issue_value = ResidualWidth'($signed(start_head.amount));
    end else if (grant_undo) begin
      issue_kind = OP_UNDO;
      issue_und  = undo_und;
    end else if (grant_host) begin
      issue_kind      = host.op.kind;
      issue_und       = host.op.und;
      issue_value     = host.op.value;
      issue_net_hedge = host.op.net_hedge;
    end
  end

  assign op.early_valid = issue_valid;
  assign op.early.kind = issue_kind;
  assign op.early.und = issue_und;
  assign op.early.lot = grant_host ? host.op.lot : '0;
  assign op.early.lot_reject = grant_host ? host.op.lot_reject : LOT_REJ_NONE;

  // position pipeline
  btw_op_kind_e late_kind;
  logic [UndWidth-1:0] late_und;
  btw_pos_entry_t late_pos;
  logic signed [OrderUnitsWidth-1:0] late_amount;
  btw_freeze_e late_freeze;

  btw_pos_pipe u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_valid    (issue_valid),
      .issue_kind     (issue_kind),
      .issue_und      (issue_und),
      .issue_opt_ecc  (reject == REJ_OPT_DATA_ECC),
      .issue_value    (issue_value),
      .issue_net_hedge(issue_net_hedge),
      .issue_qty      (fill_qty),
      .issue_units    (lkp.rsp.entry.hedge_units),
      .undo_qty       (undo_qty),
      .undo_units     (undo_units),
      .late_valid     (op.late_valid),
      .late_kind      (late_kind),
      .late_und       (late_und),
      .late_pos       (late_pos),
      .late_amount    (late_amount),
      .late_freeze    (late_freeze),
      .corr_inc       (corr_inc),
      .uncorr_inc     (uncorr_inc)
  );

  assign op.late = '{late_kind, late_und, late_pos, late_amount, late_freeze};

  // rejected records
  logic [EventInputs-1:0] event_push;
  btw_event_t event_in[EventInputs];
  logic event_overflow;

  assign event_push[0] = fill_item && reject == REJ_OPT_UND_ECC;
  assign event_in[0] = '{32'b0, 32'b0, 32'b0, {EVT_OPT_INDEX_LOST, 10'b0, item.opt_id}};
  assign event_push[1] = fill_rejected;
  assign event_in[1] = '{
          {item.side_raw, item.qty_low},
          item.seq[63:32],
          item.seq[31:0],
          {EVT_RECORD_REJECTED, reject, item.line, item.slot, item.opt_id_low}
      };

  btw_pos_events #(
      .Inputs(EventInputs),
      .Depth (EventDepth)
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (event_push),
      .push_event(event_in),
      .valid     (evt.valid),
      .event_data(evt.event_data),
      .overflow  (event_overflow)
  );

  // refused events, to the controller
  always_ff @(posedge clk) begin
    if (!rst_n) evt.overflow <= 1'b0;
    else evt.overflow <= event_overflow;
  end

  // counter strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rejected_inc <= 1'b0;
      undone_inc   <= 1'b0;
    end else begin
      rejected_inc <= fill_rejected;
      undone_inc   <= grant_undo;
    end
  end

endmodule
