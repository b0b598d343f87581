module btw_tcp_sndbuf_chk
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    bufwr_valid,
    input logic                    bufwr_ready,
    input logic [BufAddrWidth-1:0] bufwr_addr,
    input logic [ BufDataBits-1:0] bufwr_data,

    input logic                   resend_valid,
    input logic                   resend_ready,
    input logic [  ConnWidth-1:0] resend_conn,
    input logic [MsgLenWidth-1:0] resend_length,
    input logic                   resend_error,
    input logic [  ConnWidth-1:0] resend_error_conn,

    input logic                      offer,
    input logic                      claim,
    input logic [     ConnWidth-1:0] claim_conn,
    input logic [   MsgLenWidth-1:0] claim_length,
    input logic                      wr_valid,
    input logic [   SlotIdWidth-1:0] wr_slot,
    input logic [SlotIndexWidth-1:0] wr_index,
    input logic                      done,
    input logic [   SlotIdWidth-1:0] done_slot,
    input logic [   MsgLenWidth-1:0] done_length,
    input logic                      done_held,
    input logic                      decide,
    input logic                      drop,
    input logic [   SlotIdWidth-1:0] drop_slot,
    input logic [   SlotIdWidth-1:0] offer_slot,

    input logic ram_en,
    input logic write_phase,

    input btw_tcp_count_t count
);

  localparam int BeatCountWidth = $clog2(SlotBeats + 1);
  localparam logic [MsgLenWidth-1:0] MaxLength = MsgLenWidth'(MaxMsgBytes);

  // ports closed in reset and the cycle after it
  assert property (@(posedge clk) !rst_n |=> !bufwr_ready && !resend_ready)
  else $error("btw_tcp_sndbuf_chk: port ready during or right after reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bufwr_ready, resend_ready, claim, wr_valid, done, drop, resend_error}
  ))
  else $error("btw_tcp_sndbuf_chk: unknown control output");

  // writes in every other cycle from the first one, reads in the others
  logic phase_started;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_started <= 1'b0;
    else if (bufwr_ready) phase_started <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) phase_started |-> bufwr_ready != $past(
      bufwr_ready
  ))
  else $error("btw_tcp_sndbuf_chk: write and read cycles do not alternate");

  assert property (@(posedge clk) disable iff (!rst_n) bufwr_ready == write_phase)
  else $error("btw_tcp_sndbuf_chk: ready outside the write cycles");

  assert property (@(posedge clk) disable iff (!rst_n) ram_en && write_phase |-> bufwr_valid)
  else $error("btw_tcp_sndbuf_chk: RAM written without a word");

  // the message unit holds its word until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) bufwr_valid && !bufwr_ready |=>
      bufwr_valid && $stable(
      {bufwr_addr, bufwr_data}
  ))
  else $error("btw_tcp_sndbuf_chk: buffer word dropped or changed before ready");

  // requests
  assert property (@(posedge clk) disable iff (!rst_n) resend_ready |-> offer)
  else $error("btw_tcp_sndbuf_chk: request taken without an offered slot");

  assert property (@(posedge clk) disable iff (!rst_n) claim == (resend_valid && resend_ready))
  else $error("btw_tcp_sndbuf_chk: claim is not the request handshake");

  assert property (@(posedge clk) disable iff (!rst_n) claim |-> claim_conn == resend_conn &&
      claim_length == resend_length)
  else $error("btw_tcp_sndbuf_chk: claim does not carry the request");

  assert property (@(posedge clk) disable iff (!rst_n) claim |-> claim_length != '0 &&
      claim_length <= MaxLength)
  else $error("btw_tcp_sndbuf_chk: resend length %0d out of range", claim_length);

  assert property (@(posedge clk) disable iff (!rst_n) !decide && !done_held)
  else $error("btw_tcp_sndbuf_chk: the resend writer decided a message");

  // one request at a time, each ending in exactly one done or drop
  logic open;
  logic [SlotIdWidth-1:0] open_slot;
  logic [ConnWidth-1:0] open_conn;
  logic [MsgLenWidth-1:0] open_length;
  logic [BeatCountWidth-1:0] written;
  logic [BeatCountWidth-1:0] expected_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open    <= 1'b0;
      written <= '0;
    end else begin
      if (claim) begin
        open        <= 1'b1;
        open_slot   <= offer_slot;
        open_conn   <= resend_conn;
        open_length <= claim_length;
        written     <= '0;
      end else begin
        if (done || drop) open <= 1'b0;
        if (wr_valid) written <= written + 1'b1;
      end
    end
  end

  assign expected_beats = BeatCountWidth'((open_length + MsgLenWidth'(7)) >> 3);

  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !open)
  else $error("btw_tcp_sndbuf_chk: second claim before the first ended");

  assert property (@(posedge clk) disable iff (!rst_n) (done || drop || wr_valid) |-> open)
  else $error("btw_tcp_sndbuf_chk: slot activity without a request");

  assert property (@(posedge clk) disable iff (!rst_n) !(done && drop))
  else $error("btw_tcp_sndbuf_chk: done and drop together");

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_slot == open_slot &&
      wr_index == SlotIndexWidth'(written))
  else $error("btw_tcp_sndbuf_chk: beat %0d written out of order or to another slot", wr_index);

  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_slot == open_slot &&
      done_length == open_length && written == expected_beats && !wr_valid)
  else $error("btw_tcp_sndbuf_chk: done with %0d of %0d beats written", written, expected_beats);

  assert property (@(posedge clk) disable iff (!rst_n) drop |-> drop_slot == open_slot)
  else $error("btw_tcp_sndbuf_chk: drop of a slot that was not claimed");

  // an uncorrectable word
  assert property (@(posedge clk) disable iff (!rst_n) resend_error == drop)
  else $error("btw_tcp_sndbuf_chk: error and drop apart");

  assert property (@(posedge clk) disable iff (!rst_n) resend_error |-> count.buf_uncorr &&
      resend_error_conn == open_conn)
  else $error("btw_tcp_sndbuf_chk: error not counted or for another connection");

  // counters
  btw_tcp_count_t others;

  always_comb begin
    others            = count;
    others.buf_corr   = 1'b0;
    others.buf_uncorr = 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) others == '0)
  else $error("btw_tcp_sndbuf_chk: counter pulse of another unit");

endmodule
