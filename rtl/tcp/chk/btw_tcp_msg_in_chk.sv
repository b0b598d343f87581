module btw_tcp_msg_in_chk
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                s_msg_tvalid,
    input logic                s_msg_tready,
    input logic                s_msg_tlast,
    input logic [         1:0] s_msg_tuser,
    input logic                msg_sts_valid,
    input logic [NumConns-1:0] conn_ready,

    input logic                      slot_offer,
    input logic                      slot_claim,
    input logic [     ConnWidth-1:0] slot_claim_conn,
    input logic [      SeqWidth-1:0] slot_claim_seq,
    input logic [   SlotIdWidth-1:0] slot_offer_slot,
    input logic                      slot_wr_valid,
    input logic [   SlotIdWidth-1:0] slot_wr_slot,
    input logic [SlotIndexWidth-1:0] slot_wr_index,
    input logic                      slot_done,
    input logic [   SlotIdWidth-1:0] slot_done_slot,
    input logic [   MsgLenWidth-1:0] slot_done_length,
    input logic                      slot_done_held,
    input logic                      slot_decide,
    input logic [   SlotIdWidth-1:0] slot_decide_slot,
    input logic                      slot_drop,
    input logic [   SlotIdWidth-1:0] slot_drop_slot,

    input logic                    bufwr_valid,
    input logic                    bufwr_ready,
    input logic [BufAddrWidth-1:0] bufwr_addr,
    input logic [ BufDataBits-1:0] bufwr_data,
    input logic [             2:0] queue_count,

    input logic [NumConns-1:0][SeqWidth-1:0] nxt,
    input logic [NumConns-1:0][SeqWidth-1:0] spec,
    input logic [NumConns-1:0][SeqWidth-1:0] una,
    input logic [NumConns-1:0]               takes,

    input logic                 stop_valid,
    input logic                 stop_ready,
    input logic [ConnWidth-1:0] stop_conn_id,
    input logic                 stop_done,
    input logic [ConnWidth-1:0] stop_done_conn
);

  localparam logic [SeqWidth-1:0] SpecLimit = SeqWidth'(BufConnBytes - BufWordBytes);

  typedef enum logic [1:0] {
    SlotFree,
    SlotWriting,
    SlotHeld
  } slot_use_e;

  // message ends seen at the port, tracked apart from the unit's own grammar
  logic skip;
  logic in_body;
  logic in_held;
  logic in_discard;
  logic beat;
  logic hold_beat;
  logic ending;
  logic [2:0] ending_age;
  int outstanding;

  // payload slots as the unit uses them
  slot_use_e [NumSlots-1:0] slot_use;
  logic [NumSlots-1:0][SlotIndexWidth:0] slot_beats;

  assign beat = s_msg_tvalid && s_msg_tready && !skip;
  assign hold_beat = s_msg_tlast && s_msg_tuser == 2'b10;
  assign ending = beat && !in_discard && (in_held || in_body && s_msg_tlast && !hold_beat ||
      !in_body && !in_held && s_msg_tlast && s_msg_tuser == 2'b00);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip        <= 1'b1;
      in_body     <= 1'b0;
      in_held     <= 1'b0;
      in_discard  <= 1'b0;
      ending_age  <= '0;
      outstanding <= 0;
    end else begin
      if (!s_msg_tvalid || s_msg_tlast) skip <= 1'b0;
      if (beat) begin
        if (in_discard) begin
          in_discard <= !s_msg_tlast;
        end else if (in_held) begin
          in_held <= 1'b0;
          in_discard <= !s_msg_tlast;
        end else if (!s_msg_tlast) begin
          in_body <= 1'b1;
        end else begin
          in_body <= 1'b0;
          in_held <= hold_beat;
        end
      end
      ending_age  <= {ending_age[1:0], ending};
      outstanding <= outstanding + int'(ending) - int'(msg_sts_valid);
    end
  end

  // port handshakes in and right after reset
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_msg_tready && !stop_ready && !msg_sts_valid &&
      conn_ready == '0)
  else $error("btw_tcp_msg_in_chk: a port is open in reset");

  a_tready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_msg_tready && !stop_ready && !msg_sts_valid &&
      conn_ready == '0)
  else $error("btw_tcp_msg_in_chk: a port is open in the first cycle after reset");

  // one status per message, in time
  a_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n) msg_sts_valid |-> outstanding > 0)
  else $error("btw_tcp_msg_in_chk: status with no message ended");

  a_status_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= int'(ending_age[0]) + int'(ending_age[1]) + int'(ending_age[2]))
  else $error("btw_tcp_msg_in_chk: a message has had no status for 3 cycles");

  // send buffer words
  a_bufwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bufwr_valid && !bufwr_ready |=> bufwr_valid && $stable(
      bufwr_addr
  ) && $stable(
      bufwr_data
  ))
  else $error("btw_tcp_msg_in_chk: buffer write changed before ready");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4)
  else $error("btw_tcp_msg_in_chk: buffer write queue overflow");

  // slot claims
  a_claim_offer :
  assert property (@(posedge clk) disable iff (!rst_n) slot_claim |-> slot_offer &&
      slot_use[slot_offer_slot] == SlotFree)
  else $error("btw_tcp_msg_in_chk: claim without a free offered slot");

  a_claim_seq :
  assert property (@(posedge clk) disable iff (!rst_n) slot_claim |-> slot_claim_seq == nxt[slot_claim_conn])
  else $error("btw_tcp_msg_in_chk: claim at a sequence number other than NXT");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_use   <= {NumSlots{SlotFree}};
      slot_beats <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_wr_valid && slot_wr_slot == SlotIdWidth'(s)) slot_beats[s] <= slot_beats[s] + 1'b1;
        if (slot_done && slot_done_slot == SlotIdWidth'(s)) begin
          slot_use[s] <= slot_done_held ? SlotHeld : SlotFree;
        end
        if (slot_drop && slot_drop_slot == SlotIdWidth'(s)) slot_use[s] <= SlotFree;
        if (slot_decide && slot_decide_slot == SlotIdWidth'(s)) slot_use[s] <= SlotFree;
        if (slot_claim && slot_offer_slot == SlotIdWidth'(s)) begin
          slot_use[s]   <= SlotWriting;
          slot_beats[s] <= '0;
        end
      end
    end
  end

  a_wr_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_wr_valid |-> slot_use[slot_wr_slot] == SlotWriting &&
      slot_wr_index == slot_beats[slot_wr_slot][SlotIndexWidth-1:0] && !slot_beats[slot_wr_slot][SlotIndexWidth])
  else $error("btw_tcp_msg_in_chk: slot beat out of order or to a slot not claimed");

  a_done_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_done |-> slot_use[slot_done_slot] == SlotWriting && slot_done_length != '0 &&
      slot_done_length <= MsgLenWidth'(MaxMsgBytes) &&
      ((MsgLenWidth + 1)'(slot_done_length) + (MsgLenWidth + 1)'(7)) >> 3 ==
      (MsgLenWidth + 1)'(slot_beats[slot_done_slot]) + (MsgLenWidth + 1)'(slot_wr_valid))
  else $error("btw_tcp_msg_in_chk: done for a slot not being written, or its length disagrees");

  a_drop_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_drop |-> slot_use[slot_drop_slot] == SlotWriting && !slot_done)
  else $error("btw_tcp_msg_in_chk: drop of a slot not being written");

  a_decide_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_decide |-> slot_use[slot_decide_slot] == SlotHeld)
  else $error("btw_tcp_msg_in_chk: decision for a slot that holds no undecided message");

  // pointers
  for (genvar c = 0; c < NumConns; c++) begin : g_conn
    a_nxt_spec :
    assert property (@(posedge clk) disable iff (!rst_n) seq_le(nxt[c], spec[c]))
    else $error("btw_tcp_msg_in_chk: conn %0d SPEC below NXT", c);

    a_spec_room :
    assert property (@(posedge clk) disable iff (!rst_n) takes[c] |-> spec[c] - una[c] <= SpecLimit)
    else $error("btw_tcp_msg_in_chk: conn %0d SPEC more than the buffer less a word past UNA", c);

    a_ready_takes :
    assert property (@(posedge clk) disable iff (!rst_n) conn_ready[c] |-> takes[c])
    else $error("btw_tcp_msg_in_chk: conn %0d ready while not taking messages", c);
  end

  // stop requests
  a_stop_takes :
  assert property (@(posedge clk) disable iff (!rst_n) stop_valid && stop_ready |=> !takes[$past(
      stop_conn_id
  )])
  else $error("btw_tcp_msg_in_chk: connection still takes messages after a stop");

  a_stop_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid && stop_ready |=> stop_done && stop_done_conn == $past(
      stop_conn_id
  ))
  else $error("btw_tcp_msg_in_chk: stop not answered in the next cycle");

  a_done_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_done |-> $past(
      stop_valid && stop_ready
  ))
  else $error("btw_tcp_msg_in_chk: stop answer without a request");

endmodule
