module btw_tx_build_fv
  import btw_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          start,
    input btw_order_t                                    order,
    input logic          [UndoEntries-1:0]               pending,
    input logic          [UndoEntries-1:0]               failed,
    input logic          [UndoEntries-1:0][UndWidth-1:0] und,
    input logic                                          kill,
    input logic                                          m_tready,
    input btw_tpl_cfg_t                                  tpl,
    input logic          [ UndoIdxWidth-1:0]               watch
);



  btw_ord_if ord ();
  btw_dep_if dep ();
  btw_hop_if hop ();
  btw_evt_if evt ();

  assign ord.start = start;
  assign ord.order = order;
  assign dep.pending = pending;
  assign dep.failed = failed;
  assign dep.und = und;

  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tvalid;
  logic m_tlast;
  logic m_tuser;
  logic msg_in_flight;
  logic committed_inc;
  logic aborted_inc;

  btw_tx_build dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord          (ord),
      .dep          (dep),
      .hop          (hop),
      .kill         (kill),
      .tpl          (tpl),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tvalid     (m_tvalid),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .m_tready     (m_tready),
      .evt          (evt),
      .msg_in_flight(msg_in_flight),
      .committed_inc(committed_inc),
      .aborted_inc  (aborted_inc)
  );

  // the run starts in reset
  logic started = 1'b0;
  logic was_reset;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    was_reset <= !rst_n;
  end

  assume property (@(posedge clk) started || !rst_n);

  // the template is static while a message may be in flight
  btw_tpl_cfg_t tpl_first;
  logic [UndoIdxWidth-1:0] watch_first;

  always_ff @(posedge clk) begin
    tpl_first   <= tpl;
    watch_first <= watch;
  end

  assume property (@(posedge clk) !started || tpl == tpl_first && watch == watch_first);
  assume property (@(posedge clk) tpl.length >= 8'd9 && tpl.length <= 8'(TplBytes));

  // the order queue starts a message only when the builder is idle and done
  logic start_last;

  always_ff @(posedge clk) start_last <= rst_n && start;

  assume property (@(posedge clk) !start || !ord.busy && !ord.done && !start_last);

  // Undo log entries go from free to pending, from pending to failed or free,
  // and from failed to free, and keep their underlying while held.
  logic [UndoEntries-1:0] held_last;
  logic [UndoEntries-1:0] failed_last;
  logic [UndoEntries-1:0][UndWidth-1:0] und_last;

  always_ff @(posedge clk) begin
    held_last   <= rst_n ? pending | failed : '0;
    failed_last <= rst_n ? failed : '0;
    und_last    <= und;
  end

  assume property (@(posedge clk) (pending & failed) == '0);
  assume property (@(posedge clk) (failed & ~held_last) == '0);
  assume property (@(posedge clk) (pending & failed_last) == '0);

  for (genvar i = 0; i < UndoEntries; i++) begin : g_entry
    assume property (@(posedge clk) !held_last[i] || !(pending[i] || failed[i])
        || und[i] == und_last[i]);
  end

  // messages in flight, counted at the ports
  logic open;
  logic final_taken;
  btw_order_t opened;

  assign final_taken = m_tvalid && m_tready && m_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else begin
      if (start) open <= 1'b1;
      else if (ord.done) open <= 1'b0;
      if (start) opened <= order;
    end
  end

  // at most one message in flight, and each ends exactly once
  assert property (@(posedge clk) !rst_n || !ord.done || open);
  assert property (@(posedge clk) !rst_n || !open || ord.busy || ord.done);
  assert property (@(posedge clk) !rst_n || was_reset || !ord.done || $past(final_taken));
  assert property (@(posedge clk) !rst_n || !final_taken || open || dut.boot);

  // the completion carries the order that was started
  assert property (@(posedge clk) !rst_n || !ord.done || hop.op.und == opened.und
      && evt.event_data.w1 == opened.clordid && ord.done_und == opened.und);

  // One entry, chosen freely by watch, that matched the order at its start is followed
  // until it is released. The last beat must wait for it, and once it has
  // failed the message must not commit.
  logic watching;
  logic tainted;
  logic watch_held;

  assign watch_held = pending[watch] || failed[watch];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      tainted  <= 1'b0;
    end else begin
      if (start) watching <= und[watch] == order.und && watch_held;
      else if (!watch_held) watching <= 1'b0;

      if (start) tainted <= und[watch] == order.und && failed[watch];
      else if (watching && failed[watch]) tainted <= 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || !(m_tvalid && m_tlast && !m_tuser) || !watching
      || !watch_held || $past(m_tvalid && m_tlast && !m_tuser));
  assert property (@(posedge clk) !rst_n || !ord.done || !ord.done_commit || !tainted);

  // how the builder holds that state, so that induction can start anywhere
  assert property (@(posedge clk) !rst_n || open == (dut.active || ord.done));
  assert property (@(posedge clk) !rst_n || !m_tvalid || dut.active || dut.boot);
  assert property (@(posedge clk) !rst_n || !m_tvalid || !m_tuser || m_tlast);
  assert property (@(posedge clk) !rst_n || !dut.boot || !open && !dut.active);
  assert property (@(posedge clk) !rst_n || !dut.boot_wait || dut.boot && !m_tvalid);
  assert property (@(posedge clk) !rst_n || !open || dut.order_q == opened);
  assert property (@(posedge clk) !rst_n || watching == dut.dep_set[watch]);
  assert property (@(posedge clk) !rst_n || !open || !tainted || ord.done || dut.abort_req
      || m_tvalid && m_tuser || watching && failed[watch]);
  assert property (@(posedge clk) !rst_n || !open || !(m_tvalid && m_tlast && !m_tuser)
      || !watching && !tainted);

  // reachability
  cover property (@(posedge clk) rst_n && ord.done && ord.done_commit && opened.und == und[watch]
      && $past(watching, 4));
  cover property (@(posedge clk) rst_n && ord.done && !ord.done_commit && tainted);

endmodule
