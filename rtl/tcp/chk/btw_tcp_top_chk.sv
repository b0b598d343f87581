module btw_tcp_top_chk
  import btw_tcp_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic            [   NumConns-1:0][SeqWidth-1:0] una,
    input logic            [   NumConns-1:0][SeqWidth-1:0] max,
    input logic            [   NumConns-1:0][SeqWidth-1:0] sch,
    input logic            [   NumConns-1:0][SeqWidth-1:0] nxt,
    input logic            [   NumConns-1:0][SeqWidth-1:0] spec,
    input btw_tcp_state_e  [   NumConns-1:0]               state,
    input logic                                            open_valid,
    input logic            [  ConnWidth-1:0]               open_conn,
    input logic                                            resend_valid,
    input logic                                            resend_ready,
    input btw_tcp_resend_e                                 resend_kind,
    input logic            [  ConnWidth-1:0]               resend_conn,
    input logic            [   SeqWidth-1:0]               resend_seq,
    input logic            [MsgLenWidth-1:0]               resend_length,
    input logic                                            mac_tx_tvalid,
    input logic                                            mac_tx_tready,
    input logic                                            mac_tx_tlast
);

  localparam logic [SeqWidth-1:0] SpecLimit = SeqWidth'(BufConnBytes - BufWordBytes);
  localparam int NxtSettle = 5;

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

  // NXT of the last few cycles, the oldest last
  logic [NxtSettle-1:0][NumConns-1:0][SeqWidth-1:0] nxt_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nxt_history <= '0;
    end else begin
      nxt_history[0] <= nxt;
      for (int i = 1; i < NxtSettle; i++) nxt_history[i] <= nxt_history[i-1];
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
    // cycles after its ending beat, and NXT moves 1 cycle after that beat.
    // New data read from the buffer must lie below NXT as it was 5 cycles
    // before the handshake, whatever NXT has done since.
    a_resend_new_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        resend_valid && resend_ready && resend_kind inside {ResendNew, ResendProbe} &&
        resend_conn == ConnWidth'(c)
        |-> seq_le(
        resend_seq + SeqWidth'(resend_length), nxt_history[NxtSettle-1][c]
    ));
  end

  // no underrun: a frame once started is presented in every cycle to its end
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> mac_tx_tvalid);
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && !mac_tx_tready |=> mac_tx_tvalid);

endmodule
