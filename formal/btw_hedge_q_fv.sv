module btw_hedge_q_fv
  import btw_pkg::*;
#(
    parameter bit Coalesce = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dec_valid,
    input btw_decision_t                    decision,
    input logic                             inflight_busy,
    input logic                             busy,
    input logic                             done,
    input logic                             done_commit,
    input logic                             gap_inhibit,
    input logic                             host_inhibit,
    input logic                             kill,
    input logic                             arm,
    input logic                             clordid_write,
    input logic          [ClOrdIdWidth-1:0] clordid_value
);

  btw_dec_if dec ();
  btw_ord_if ord ();
  btw_hop_if hop ();
  btw_evt_if evt ();

  logic armed;
  logic [ClOrdIdWidth-1:0] clordid_next;
  logic init_busy;
  logic corr_inc;
  logic uncorr_inc;

  assign dec.valid = dec_valid;
  assign dec.decision = decision;
  assign dec.inflight_busy = inflight_busy;

  btw_hedge_q #(
      .Coalesce(Coalesce)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec          (dec),
      .ord          (ord),
      .hop          (hop),
      .evt          (evt),
      .gap_inhibit  (gap_inhibit),
      .host_inhibit (host_inhibit),
      .kill         (kill),
      .arm          (arm),
      .armed        (armed),
      .clordid_write(clordid_write),
      .clordid_value(clordid_value),
      .clordid_next (clordid_next),
      .init_busy    (init_busy),
      .corr_inc     (corr_inc),
      .uncorr_inc   (uncorr_inc)
  );

  // the run starts in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || !rst_n);

  // The message builder as its own proof leaves it: busy from start to
  // completion, and one completion for each start.
  logic open;
  logic [UndWidth-1:0] open_und;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else begin
      if (ord.start) open <= 1'b1;
      else if (done) open <= 1'b0;
      if (ord.start) open_und <= ord.order.und;
    end
  end

  assign ord.busy = busy;
  assign ord.done = done;
  assign ord.done_commit = done_commit;
  assign ord.done_und = open_und;

  assume property (@(posedge clk) !rst_n || !done || open && !ord.start);
  assume property (@(posedge clk) !rst_n || !open || busy || done);

  // the host writes the next id only while disarmed with no message in flight
  assume property (@(posedge clk) !rst_n || !clordid_write || !armed && !open && !ord.start);

  // ids advance by one at each commit, so an aborted message's id is reused
  logic [ClOrdIdWidth-1:0] expected_id;

  always_ff @(posedge clk) begin
    if (!rst_n) expected_id <= '0;
    else if (clordid_write) expected_id <= clordid_value;
    else if (done && done_commit) expected_id <= expected_id + 1'b1;
  end

  assert property (@(posedge clk) !rst_n || !ord.start || !open);
  assert property (@(posedge clk) !rst_n || !ord.start || ord.order.clordid == expected_id);
  assert property (@(posedge clk) !rst_n || clordid_next == expected_id);

  // An uncorrectable queue word empties the FIFO, starts the sweep at
  // underlying 0 and raises the event. The sweep queues only queued
  // underlyings outside the head, or the one a decision queues at the sweep
  // point, in cycles whose decision does not push.
  logic flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) flushed <= 1'b0;
    else flushed <= dut.fifo_flush;
  end

  assert property (@(posedge clk) !rst_n || !flushed || dut.rebuild && dut.sweep_und == '0 &&
      dut.fifo_count == '0 && !dut.read_loaded);
  assert property (@(posedge clk) !rst_n || evt.valid == flushed);
  assert property (@(posedge clk) !rst_n || !dut.sweep_push || !dut.fifo_push &&
      (dut.order_queued[dut.sweep_und] && !(dut.head_loaded && dut.head_und == dut.sweep_und) ||
       dut.enqueue && decision.und == dut.sweep_und));
  assert property (@(posedge clk) !rst_n || !dut.read_to_head || !dut.read_double_err);

  // A head word read with an uncorrectable error never starts. It is
  // replaced only by a forwarded decision or by the next underlying.
  logic head_corrupt;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) head_corrupt <= 1'b0;
    else if (!dut.head_loaded || dut.head_leaving) head_corrupt <= 1'b0;
    else if (dut.dec_head && dut.dec_set) head_corrupt <= 1'b0;
    else if (dut.head_pending && dut.ram_double_err) head_corrupt <= 1'b1;
  end

  assert property (@(posedge clk) !rst_n || !head_corrupt || dut.head_loaded);
  assert property (@(posedge clk) !rst_n || !head_corrupt || !dut.order_valid[dut.head_und]);
  assert property (@(posedge clk) !rst_n || !head_corrupt || !dut.head_start || dut.start_from_dec);

  // in the slim build nothing is queued while disarmed
  if (!Coalesce) begin : g_slim
    assert property (@(posedge clk) !rst_n || armed || dut.order_queued == '0);
  end

  // reachability
  logic [1:0] commits;

  always_ff @(posedge clk) begin
    if (!rst_n) commits <= '0;
    else if (done && done_commit && commits != 2'd3) commits <= commits + 1'b1;
  end

  cover property (@(posedge clk) rst_n && ord.start && commits == 2'd2);

endmodule
