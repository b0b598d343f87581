// only some fields of the order and decision structs are checked
// verilator lint_off UNUSEDSIGNAL
module btw_tx_build_chk
  import btw_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          start,
    input btw_order_t                                    order,
    input logic                                          busy,
    input logic                                          done,
    input logic                                          done_commit,
    input logic          [   UndWidth-1:0]               done_und,
    input logic          [UndoEntries-1:0]               dep_pending,
    input logic          [UndoEntries-1:0]               dep_failed,
    input logic          [UndoEntries-1:0][UndWidth-1:0] dep_und,
    input logic                                          hop_valid,
    input btw_hedge_op_t                                 hop_op,
    input logic          [           63:0]               m_tdata,
    input logic          [            7:0]               m_tkeep,
    input logic                                          m_tvalid,
    input logic                                          m_tlast,
    input logic                                          m_tuser,
    input logic                                          m_tready,
    input logic                                          evt_valid,
    input btw_event_t                                    event_data,
    input logic                                          msg_in_flight,
    input logic                                          committed_inc,
    input logic                                          aborted_inc
);

  logic [UndoEntries-1:0] start_set;
  logic [UndoEntries-1:0] dep_set;
  logic in_flight;
  btw_order_t order_q;
  logic last_shown;

  // own copy of the dependency set
  for (genvar i = 0; i < UndoEntries; i++) begin : g_dep
    assign start_set[i] = dep_und[i] == order.und && (dep_pending[i] || dep_failed[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dep_set   <= '0;
      in_flight <= 1'b0;
      order_q   <= '0;
    end else begin
      dep_set <= (start ? start_set : dep_set) & (dep_pending | dep_failed);
      if (start) order_q <= order;
      if (start) in_flight <= 1'b1;
      else if (done) in_flight <= 1'b0;
    end
  end

  assign last_shown = m_tvalid && m_tlast && !m_tuser;

  // AXI4-Stream source rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ))
  else $error("btw_tx_build_chk: beat changed or withdrawn before it was accepted");

  assert property (@(posedge clk) !rst_n |=> !m_tvalid)
  else $error("btw_tx_build_chk: tvalid in reset");

  assert property (@(posedge clk) !rst_n ##1 rst_n |=> !m_tvalid)
  else $error("btw_tx_build_chk: tvalid in the first cycle after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tuser |-> m_tlast && m_tkeep == 8'h01 && m_tdata == '0)
  else $error("btw_tx_build_chk: malformed abort beat");

  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == 8'hff)
  else $error("btw_tx_build_chk: partial tkeep %h before the last beat", m_tkeep);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast |-> m_tkeep[0] && (m_tkeep & (m_tkeep + 1'b1)) == '0)
  else $error("btw_tx_build_chk: tkeep %h not contiguous from bit 0", m_tkeep);

  // one message at a time
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && !in_flight)
  else $error("btw_tx_build_chk: start with a message in flight");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> msg_in_flight)
  else $error("btw_tx_build_chk: msg_in_flight low at start");

  assert property (@(posedge clk) disable iff (!rst_n) in_flight && !done |-> busy && msg_in_flight)
  else $error("btw_tx_build_chk: busy low while a message is in flight");

  // the held last beat
  assert property (@(posedge clk) disable iff (!rst_n) last_shown && !$past(
      last_shown
  ) |-> $past(
      (dep_set & (dep_pending | dep_failed)) == '0
  ))
  else $error("btw_tx_build_chk: last beat presented while a dependency is pending or failed");

  // a message whose dependency failed must end in an abort
  logic dep_failed_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) dep_failed_seen <= 1'b0;
    else if (start) dep_failed_seen <= (start_set & dep_failed) != '0;
    else if ((dep_set & dep_failed) != '0) dep_failed_seen <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) done && done_commit |-> !dep_failed_seen)
  else $error("btw_tx_build_chk: message committed after one of its dependencies failed");

  // completion
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(
      m_tvalid && m_tready && m_tlast
  ) && in_flight)
  else $error("btw_tx_build_chk: done without a final beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      hop_valid == done && evt_valid == done && committed_inc == (done && done_commit) &&
      aborted_inc == (done && !done_commit))
  else $error("btw_tx_build_chk: op, event and counters disagree with done");

  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_commit == !$past(
      m_tuser
  ) && done_und == order_q.und && hop_op.und == order_q.und && hop_op.amount == order_q.amount &&
      hop_op.kind == (done_commit ? OP_COMMIT : OP_ABORT))
  else $error("btw_tx_build_chk: completion op does not match the order");

  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> event_data.w0[31:24] == (done_commit ? EVT_MSG_COMMIT : EVT_MSG_ABORT) &&
      event_data.w0[9:0] == order_q.und && event_data.w1 == order_q.clordid &&
      event_data.w2 == order_q.amount[31:0] && event_data.w3 == order_q.instrument)
  else $error("btw_tx_build_chk: completion event does not match the order");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind btw_tx_build btw_tx_build_chk u_tx_build_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (ord.start),
    .order        (ord.order),
    .busy         (ord.busy),
    .done         (ord.done),
    .done_commit  (ord.done_commit),
    .done_und     (ord.done_und),
    .dep_pending  (dep.pending),
    .dep_failed   (dep.failed),
    .dep_und      (dep.und),
    .hop_valid    (hop.valid),
    .hop_op       (hop.op),
    .m_tdata      (m_tdata),
    .m_tkeep      (m_tkeep),
    .m_tvalid     (m_tvalid),
    .m_tlast      (m_tlast),
    .m_tuser      (m_tuser),
    .m_tready     (m_tready),
    .evt_valid    (evt.valid),
    .event_data   (evt.event_data),
    .msg_in_flight(msg_in_flight),
    .committed_inc(committed_inc),
    .aborted_inc  (aborted_inc)
);
