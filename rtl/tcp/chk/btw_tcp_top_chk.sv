module btw_tcp_top_chk
  import btw_tcp_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic           [ NumConns-1:0][SeqWidth-1:0] una,
    input logic           [ NumConns-1:0][SeqWidth-1:0] max,
    input logic           [ NumConns-1:0][SeqWidth-1:0] sch,
    input logic           [ NumConns-1:0][SeqWidth-1:0] nxt,
    input logic           [ NumConns-1:0][SeqWidth-1:0] spec,
    input btw_tcp_state_e [ NumConns-1:0]               state,
    input logic                                         open_valid,
    input logic           [ConnWidth-1:0]               open_conn,
    input logic                                         resend_valid,
    input logic                                         resend_ready,
    input btw_tcp_resend_e                              resend_kind,
    input logic           [ConnWidth-1:0]               resend_conn,
    input logic                                         mac_tx_tvalid,
    input logic                                         mac_tx_tready,
    input logic                                         mac_tx_tlast
);

  localparam logic [SeqWidth-1:0] SpecLimit = SeqWidth'(BufConnBytes - BufWordBytes);
  localparam int NxtSettle = 5;
  localparam int AgeWidth = $clog2(NxtSettle + 1);

  logic [NumConns-1:0] settled;
  logic in_frame;

  // pointers of a connection are checked from the second cycle after its open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled  <= '0;
      in_frame <= 1'b0;
    end else begin
      for (int c = 0; c < NumConns; c++) begin
        if (open_valid && open_conn == ConnWidth'(c)) settled[c] <= 1'b0;
        else if (state[c] != StClosed) settled[c] <= 1'b1;
      end
      if (mac_tx_tvalid && mac_tx_tready) in_frame <= !mac_tx_tlast;
    end
  end

  // cycles for which NXT has held its present value, this one included
  logic [NumConns-1:0][SeqWidth-1:0] nxt_q;
  logic [NumConns-1:0][AgeWidth-1:0] nxt_age_q;
  logic [NumConns-1:0][AgeWidth-1:0] nxt_age;

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      if (nxt[c] != nxt_q[c]) nxt_age[c] = AgeWidth'(1);
      else if (nxt_age_q[c] < AgeWidth'(NxtSettle)) nxt_age[c] = nxt_age_q[c] + 1'b1;
      else nxt_age[c] = nxt_age_q[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nxt_q     <= '0;
      nxt_age_q <= {NumConns{AgeWidth'(NxtSettle)}};
    end else begin
      nxt_q     <= nxt;
      nxt_age_q <= nxt_age;
    end
  end

  for (genvar c = 0; c < NumConns; c++) begin : g_conn
    logic checked;
    logic fin_phase;

    assign checked   = settled[c] && state[c] != StClosed;
    assign fin_phase = state[c] inside {StFinWait1, StFinWait2, StClosing, StTimeWait, StLastAck};

    // pointer order, the FIN taking one number past MAX
    a_una_max :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> seq_le(
        una[c], max[c]
    ) || (fin_phase && una[c] == max[c] + 1'b1));
    a_max_sch :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> seq_le(max[c], sch[c]));
    a_sch_spec :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> seq_le(sch[c], spec[c]));
    a_max_nxt :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> seq_le(max[c], nxt[c]));
    a_nxt_spec :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> seq_le(nxt[c], spec[c]));

    // the newest word written never reaches the oldest unacknowledged one
    a_spec_room :
    assert property (@(posedge clk) disable iff (!rst_n) checked |->
        spec[c] - una[c] <= SpecLimit || fin_phase && spec[c] - una[c] == '1);

    // The message unit can still be writing the last word of a commit 5
    // cycles after its ending beat, and a resend reads in the next odd cycle.
    a_resend_new_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        resend_valid && resend_ready && resend_kind == ResendNew && resend_conn == ConnWidth'(c)
        |-> nxt_age[c] >= AgeWidth'(NxtSettle));
  end

  // no underrun: a frame once started is presented in every cycle to its end
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> mac_tx_tvalid);
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && !mac_tx_tready |=> mac_tx_tvalid);

endmodule
