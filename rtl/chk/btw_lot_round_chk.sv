module btw_lot_round_chk
  import btw_pkg::*;
#(
    parameter int WriteBackSlots = 4
) (
    // verilator lint_off UNUSEDSIGNAL
    // the properties read only some fields of each struct
    input logic                                clk,
    input logic                                rst_n,
    input logic                                early_valid,
    input btw_op_early_t                       early,
    input logic                                late_valid,
    input btw_op_late_t                        late,
    input logic                                dec_valid,
    input btw_decision_t                       decision,
    input logic                                inflight_busy,
    input logic                                inflight_set,
    input logic                                rsp_valid,
    input btw_host_rsp_t                       rsp,
    input logic                                evt_valid,
    input logic                                init_busy,
    input logic                                inflight_valid,
    input btw_inflight_t                       inflight,
    input logic                                event_overflow,
    input btw_lot_entry_t                      entry,
    input logic                                divided,
    input logic           [      LotWidth-1:0] divided_lot,
    input logic           [      LotWidth-1:0] round_remainder,
    input logic           [      LotWidth-1:0] cap_remainder,
    input logic           [WriteBackSlots-1:0] slot_valid,
    input logic           [      UndWidth-1:0] slot_und       [WriteBackSlots]
    // verilator lint_on UNUSEDSIGNAL
);

  // Verible cannot parse the field name units, so decisions and late ops are
  // read through views with the same layout.
  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    logic                              order;
    logic                              sell;
    logic [LotWidth-1:0]               lots;
    logic [OrderQtyWidth-1:0]          qty;
    logic signed [OrderUnitsWidth-1:0] amount;
    logic [InstrWidth-1:0]             instrument;
    logic [StartCountWidth-1:0]        start_count;
  } decision_view_t;

  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    btw_pos_entry_t                    pos;
    logic signed [OrderUnitsWidth-1:0] amount;
    btw_freeze_e                       freeze;
  } late_view_t;

  typedef struct packed {
    logic [UndWidth-1:0]               und;
    logic signed [OrderUnitsWidth-1:0] amount;
  } inflight_view_t;

  // verilator lint_off UNUSEDSIGNAL
  decision_view_t decided;
  late_view_t late_op;
  inflight_view_t order_in_flight;
  // verilator lint_on UNUSEDSIGNAL

  assign decided = decision_view_t'(decision);
  assign late_op = late_view_t'(late);
  assign order_in_flight = inflight_view_t'(inflight);

  logic issued;
  logic present;

  // ops in flight at a reset are dropped, so the latency checks start once
  // the pipeline has refilled
  localparam int SettleCycles = LotLatency > PosLatency ? LotLatency : PosLatency;

  localparam int SinceWidth = $clog2(SettleCycles + 1);

  logic [SinceWidth-1:0] since_reset;
  logic settled_late;
  logic settled_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != SinceWidth'(SettleCycles)) since_reset <= since_reset + 1'b1;
  end

  assign settled_late = since_reset >= SinceWidth'(PosLatency);
  assign settled_decision = since_reset >= SinceWidth'(LotLatency);

  assign issued = early_valid && early.kind != OP_NONE;
  assign present = late_valid && late.kind != OP_NONE;

  // op stream from the position unit
  assert property (@(posedge clk) disable iff (!rst_n) settled_late |-> present == $past(
      issued, PosLatency
  ))
  else $error("btw_lot_round_chk: op.late not %0d cycles after op.early", PosLatency);

  assert property (@(posedge clk) disable iff (!rst_n) present |-> late.kind == $past(
      early.kind, PosLatency
  ) && late.und == $past(
      early.und, PosLatency
  ))
  else $error("btw_lot_round_chk: op.late is not the op issued %0d cycles before", PosLatency);

  // one decision per op, LotLatency cycles later
  assert property (@(posedge clk) disable iff (!rst_n) settled_decision |-> dec_valid == $past(
      present, LotLatency
  ))
  else $error("btw_lot_round_chk: decision not %0d cycles after op.late", LotLatency);

  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> decision.kind == $past(
      late.kind, LotLatency
  ) && decision.und == $past(
      late.und, LotLatency
  ))
  else $error("btw_lot_round_chk: decision for the wrong op");

  // decision fields
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && decision.order |-> decision.lots != '0 && decision.kind != OP_CLEAR
      && decided.amount == (decision.sell ? $signed(
      {1'b0, decision.qty}
  ) : -$signed(
      {1'b0, decision.qty}
  )))
  else $error("btw_lot_round_chk: order with inconsistent lots, qty or units");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !decision.order |-> !decision.sell && decision.lots == '0
      && decision.qty == '0 && decided.amount == '0)
  else $error("btw_lot_round_chk: no-order decision with a quantity");

  // host responses
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> dec_valid && rsp.kind == decision.kind && rsp.und == decision.und)
  else $error("btw_lot_round_chk: host response without its decision");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> rsp_valid == (decision.kind inside {OP_ADJUST, OP_IOC, OP_POS_WRITE,
      OP_POS_READ, OP_LOT_WRITE, OP_LOT_READ, OP_UNFREEZE, OP_EVAL}))
  else $error("btw_lot_round_chk: host response for kind %0d", decision.kind);

  // in-flight order
  assert property (@(posedge clk) disable iff (!rst_n) inflight_set |-> !inflight_busy)
  else $error("btw_lot_round_chk: order started while one is in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      present && late.kind inside {OP_COMMIT, OP_ABORT} |-> inflight_valid
      && inflight.und == late.und)
  else $error("btw_lot_round_chk: commit or abort without its in-flight order");

  assert property (@(posedge clk) disable iff (!rst_n)
      present && late.kind == OP_COMMIT |-> late_op.amount == order_in_flight.amount)
  else $error("btw_lot_round_chk: commit units differ from the in-flight order");

  assert property (@(posedge clk) disable iff (!rst_n) inflight_busy == inflight_valid)
  else $error("btw_lot_round_chk: inflight_busy disagrees with the register");

  // lot entry at stage 1
  localparam logic [2*RecipWidth-1:0] RecipScale = (2 * RecipWidth)'(1) << 32;

  logic [2*RecipWidth-1:0] recip_low;
  logic [2*RecipWidth-1:0] recip_high;

  assign recip_low  = (2 * RecipWidth)'(entry.lot) * (2 * RecipWidth)'(entry.recip);
  assign recip_high = recip_low + (2 * RecipWidth)'(entry.lot);

  assert property (@(posedge clk) disable iff (!rst_n)
      present && entry.lot != '0 |-> recip_low <= RecipScale && recip_high > RecipScale)
  else
    $error("btw_lot_round_chk: und %0d has lot %0d with a wrong reciprocal", late.und, entry.lot);

  // one correction step is enough
  assert property (@(posedge clk) disable iff (!rst_n)
      divided && divided_lot != '0 |-> round_remainder < divided_lot && cap_remainder < divided_lot)
  else $error("btw_lot_round_chk: remainder not below lot %0d", divided_lot);

  // write-back slots hold distinct underlyings
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WriteBackSlots; i++) begin
        for (int j = i + 1; j < WriteBackSlots; j++) begin
          assert (!(slot_valid[i] && slot_valid[j] && slot_und[i] == slot_und[j]))
          else $error("btw_lot_round_chk: two write-back slots for und %0d", slot_und[i]);
        end
      end
    end
  end

  // events
  assert property (@(posedge clk) disable iff (!rst_n) !event_overflow)
  else $error("btw_lot_round_chk: event queue overflow");

  // control outputs
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dec_valid, rsp_valid, evt_valid, inflight_busy, init_busy}
  ))
  else $error("btw_lot_round_chk: unknown control output");

  assert property (@(posedge clk) !rst_n |=> init_busy && !dec_valid && !evt_valid && !inflight_busy)
  else $error("btw_lot_round_chk: not idle after reset");

endmodule

bind btw_lot_round btw_lot_round_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .early_valid    (op.early_valid),
    .early          (op.early),
    .late_valid     (op.late_valid),
    .late           (op.late),
    .dec_valid      (dec.valid),
    .decision       (dec.decision),
    .inflight_busy  (dec.inflight_busy),
    .inflight_set   (dec.inflight_set),
    .rsp_valid      (host.rsp_valid),
    .rsp            (host.rsp),
    .evt_valid      (evt.valid),
    .init_busy      (init_busy),
    .inflight_valid (inflight_valid),
    .inflight       (inflight),
    .event_overflow (event_overflow),
    .entry          (entry),
    .divided        (context_valid[4]),
    .divided_lot    (u_decide.ready.lot),
    .round_remainder(u_decide.round_remainder),
    .cap_remainder  (u_decide.cap_remainder),
    .slot_valid     (u_table.slot_valid),
    .slot_und       (u_table.slot_und)
);
