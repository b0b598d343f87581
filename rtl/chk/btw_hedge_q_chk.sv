// only some fields of the order and decision structs are checked
// verilator lint_off UNUSEDSIGNAL
module btw_hedge_q_chk
  import btw_pkg::*;
#(
    parameter bit Coalesce = 1'b1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               dec_valid,
    input btw_decision_t                      decision,
    input logic                               inflight_busy,
    input logic                               inflight_set,
    input btw_inflight_t                      inflight,
    input logic                               start,
    input btw_order_t                         order,
    input logic                               busy,
    input logic                               done,
    input logic                               done_commit,
    input logic                               hop_valid,
    input btw_hedge_op_t                      hop_op,
    input logic                               gap_inhibit,
    input logic                               host_inhibit,
    input logic                               kill,
    input logic                               arm,
    input logic                               armed,
    input logic                               clordid_write,
    input logic          [  ClOrdIdWidth-1:0] clordid_value,
    input logic          [  ClOrdIdWidth-1:0] clordid_next,
    input logic                               init_busy,
    input logic          [NumUnderlyings-1:0] order_valid,
    input logic          [NumUnderlyings-1:0] order_queued,
    input logic          [        UndWidth:0] fifo_count,
    input logic                               read_loaded,
    input logic                               head_loaded,
    input logic          [      UndWidth-1:0] head_und,
    input logic                               fifo_flush,
    input logic                               rebuild,
    input logic          [      UndWidth-1:0] sweep_und,
    input logic                               sweep_push,
    input logic                               fifo_push,
    input logic                               read_to_head,
    input logic                               read_double_err,
    input logic                               head_pending,
    input logic                               head_leaving,
    input logic                               head_start,
    input logic                               dec_head,
    input logic                               dec_set,
    input logic                               start_from_dec,
    input logic                               ram_double_err,
    input logic                               evt_valid,
    input btw_event_t                         evt_data
);

  logic [ClOrdIdWidth-1:0] expected_clordid;
  int unswept;
  int rebuild_cycles;
  int rebuild_leaves;
  logic head_corrupt;

  function automatic logic signed [OrderUnitsWidth-1:0] signed_units(
      input logic sell, input logic [OrderQtyWidth-1:0] qty);
    return sell ? OrderUnitsWidth'(qty) : -OrderUnitsWidth'(qty);
  endfunction

  // start conditions, as seen in the deciding cycle
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $past(
      armed && !gap_inhibit && !host_inhibit && !busy && !inflight_busy && !kill
  ))
  else $error("btw_hedge_q_chk: start while disarmed, inhibited, busy or killed");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("btw_hedge_q_chk: start while a message is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("btw_hedge_q_chk: starts in consecutive cycles");

  // start side effects
  assert property (@(posedge clk) disable iff (!rst_n) inflight_set == start)
  else $error("btw_hedge_q_chk: in-flight set disagrees with start");

  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> hop_valid && hop_op.kind == OP_START && hop_op.und == order.und &&
      hop_op.amount == order.amount && inflight.und == order.und && inflight.amount == order.amount)
  else $error("btw_hedge_q_chk: start op or in-flight order differs from the order");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> order.amount == signed_units(
      order.sell, order.qty
  ))
  else $error("btw_hedge_q_chk: order units %0d disagree with side and quantity", order.amount);

  // evaluations replace the starts of voided orders in the slim build only
  if (Coalesce) begin : g_no_eval
    assert property (@(posedge clk) disable iff (!rst_n) hop_valid |-> start)
    else $error("btw_hedge_q_chk: op %0d without a start", hop_op.kind);
  end else begin : g_eval
    assert property (@(posedge clk) disable iff (!rst_n)
        hop_valid && !start |-> hop_op.kind == OP_START && hop_op.amount == '0)
    else $error("btw_hedge_q_chk: unexpected op %0d", hop_op.kind);

    assert property (@(posedge clk) disable iff (!rst_n) !armed |-> order_queued == '0)
    else $error("btw_hedge_q_chk: underlying queued while disarmed");
  end

  // decisions are expected to carry units that match side and quantity
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && decision.order |-> decision.amount == signed_units(
      decision.sell, decision.qty
  ))
  else $error("btw_hedge_q_chk: decision units disagree with side and quantity");

  // client order ids
  always_ff @(posedge clk) begin
    if (!rst_n) expected_clordid <= '0;
    else if (clordid_write) expected_clordid <= clordid_value;
    else if (done && done_commit) expected_clordid <= expected_clordid + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) clordid_next == expected_clordid)
  else
    $error(
        "btw_hedge_q_chk: next client order id %0d, expected %0d", clordid_next, expected_clordid
    );

  assert property (@(posedge clk) disable iff (!rst_n) start |-> order.clordid == $past(
      clordid_next
  ))
  else $error("btw_hedge_q_chk: order carries id %0d", order.clordid);

  // arming
  assert property (@(posedge clk) !rst_n |=> !armed)
  else $error("btw_hedge_q_chk: armed after reset");

  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !armed && !start)
  else $error("btw_hedge_q_chk: armed or started after a kill");

  assert property (@(posedge clk) disable iff (!rst_n) arm && !kill |=> armed)
  else $error("btw_hedge_q_chk: arm ignored");

  assert property (@(posedge clk) disable iff (!rst_n) !init_busy)
  else $error("btw_hedge_q_chk: init_busy raised");

  // queue bookkeeping
  assert property (@(posedge clk) disable iff (!rst_n) (order_valid & ~order_queued) == '0)
  else $error("btw_hedge_q_chk: an order is valid but not queued");

  assert property (@(posedge clk) disable iff (!rst_n) kill |=> order_queued == '0)
  else $error("btw_hedge_q_chk: orders left after a kill");

  // queued underlyings that the sweep has yet to reach
  always_comb begin
    unswept = 0;
    if (rebuild) begin
      for (int i = 0; i < NumUnderlyings; i++) begin
        if (i >= int'(sweep_und) && order_queued[i] && !(head_loaded && int'(head_und) == i))
          unswept++;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      order_queued
  ) == int'(fifo_count) + int'(read_loaded) + int'(head_loaded) + unswept)
  else $error("btw_hedge_q_chk: queued bits and FIFO occupancy disagree");

  assert property (@(posedge clk) disable iff (!rst_n) !head_loaded || order_queued[head_und])
  else $error("btw_hedge_q_chk: head underlying %0d is not queued", head_und);

  // rebuild after an uncorrectable queue word
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_flush |=> rebuild && sweep_und == '0 && fifo_count == '0 && !read_loaded)
  else $error("btw_hedge_q_chk: queue not emptied for the rebuild");

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_push |-> rebuild && !fifo_push && !(head_loaded && head_und == sweep_und))
  else $error("btw_hedge_q_chk: sweep queued underlying %0d", sweep_und);

  assert property (@(posedge clk) disable iff (!rst_n) sweep_push && !kill |=> order_queued[$past(
      sweep_und
  )])
  else $error("btw_hedge_q_chk: sweep queued an underlying without an order");

  // the sweep pauses only for a decision that pushes
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild && !fifo_push && !fifo_flush && !kill |=> sweep_und == UndWidth'($past(
      sweep_und
  ) + 1'b1))
  else $error("btw_hedge_q_chk: sweep held at underlying %0d", $past(sweep_und));

  // Every pause queues an underlying that was not queued, so the rebuild ends
  // within 2 x NumUnderlyings cycles plus one for each underlying leaving the head.
  always_ff @(posedge clk) begin
    if (!rst_n || kill || fifo_flush) begin
      rebuild_cycles <= 0;
      rebuild_leaves <= 0;
    end else if (rebuild) begin
      rebuild_cycles <= rebuild_cycles + 1;
      if (head_leaving) rebuild_leaves <= rebuild_leaves + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild |-> rebuild_cycles < 2 * NumUnderlyings + rebuild_leaves)
  else
    $error(
        "btw_hedge_q_chk: rebuild running for %0d cycles with %0d departures",
        rebuild_cycles,
        rebuild_leaves
    );

  assert property (@(posedge clk) disable iff (!rst_n) read_to_head |-> !read_double_err)
  else $error("btw_hedge_q_chk: uncorrectable queue word moved to the head");

  // a head word read with an uncorrectable error never starts
  always_ff @(posedge clk) begin
    if (!rst_n || kill) head_corrupt <= 1'b0;
    else if (!head_loaded || head_leaving) head_corrupt <= 1'b0;
    else if (dec_head && dec_set) head_corrupt <= 1'b0;
    else if (head_pending && ram_double_err) head_corrupt <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) head_corrupt |-> head_loaded &&
      !order_valid[head_und])
  else
    $error("btw_hedge_q_chk: order of underlying %0d valid after an uncorrectable word", head_und);

  assert property (@(posedge clk) disable iff (!rst_n) head_corrupt && head_start |-> start_from_dec)
  else $error("btw_hedge_q_chk: start from an uncorrectable order word");

  assert property (@(posedge clk) disable iff (!rst_n) evt_valid == $past(
      fifo_flush
  ) && (!evt_valid || evt_data.w0 == {EVT_QUEUE_REBUILD, 24'h0} && evt_data.w1 == '0 &&
        evt_data.w2 == '0 && evt_data.w3 == '0))
  else $error("btw_hedge_q_chk: rebuild event %h", evt_data.w0);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind btw_hedge_q btw_hedge_q_chk #(
    .Coalesce(Coalesce)
) u_hedge_q_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dec_valid      (dec.valid),
    .decision       (dec.decision),
    .inflight_busy  (dec.inflight_busy),
    .inflight_set   (dec.inflight_set),
    .inflight       (dec.inflight),
    .start          (ord.start),
    .order          (ord.order),
    .busy           (ord.busy),
    .done           (ord.done),
    .done_commit    (ord.done_commit),
    .hop_valid      (hop.valid),
    .hop_op         (hop.op),
    .gap_inhibit    (gap_inhibit),
    .host_inhibit   (host_inhibit),
    .kill           (kill),
    .arm            (arm),
    .armed          (armed),
    .clordid_write  (clordid_write),
    .clordid_value  (clordid_value),
    .clordid_next   (clordid_next),
    .init_busy      (init_busy),
    .order_valid    (order_valid),
    .order_queued   (order_queued),
    .fifo_count     (fifo_count),
    .read_loaded    (read_loaded),
    .head_loaded    (head_loaded),
    .head_und       (head_und),
    .fifo_flush     (fifo_flush),
    .rebuild        (rebuild),
    .sweep_und      (sweep_und),
    .sweep_push     (sweep_push),
    .fifo_push      (fifo_push),
    .read_to_head   (read_to_head),
    .read_double_err(read_double_err),
    .head_pending   (head_pending),
    .head_leaving   (head_leaving),
    .head_start     (head_start),
    .dec_head       (dec_head),
    .dec_set        (dec_set),
    .start_from_dec (start_from_dec),
    .ram_double_err (ram_double_err),
    .evt_valid      (evt.valid),
    .evt_data       (evt.event_data)
);
