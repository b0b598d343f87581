// only the transmit unit's fields of the views and the count are checked
// verilator lint_off UNUSEDSIGNAL
module btw_tcp_tx_chk
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [DataWidth-1:0] mac_tx_tdata,
    input logic [KeepWidth-1:0] mac_tx_tkeep,
    input logic                 mac_tx_tvalid,
    input logic                 mac_tx_tready,
    input logic                 mac_tx_tlast,
    input logic                 mac_tx_tuser,

    input logic                                               msg_offer,
    input logic               [SlotIdWidth-1:0]               msg_offer_slot,
    input logic                                               msg_claim,
    input logic                                               resend_offer,
    input logic               [SlotIdWidth-1:0]               resend_offer_slot,
    input logic                                               resend_claim,
    input btw_tcp_slot_kind_e                                 resend_claim_kind,
    input logic               [  ConnWidth-1:0]               resend_claim_conn,
    input logic               [   SeqWidth-1:0]               resend_claim_seq,
    input logic               [   NumConns-1:0][SeqWidth-1:0] sch,
    input logic               [   NumConns-1:0][SeqWidth-1:0] max,
    input btw_tcp_state_e     [   NumConns-1:0]               state,

    input logic                         ctl_valid,
    input logic                         ctl_ready,
    input btw_tcp_ctl_e                 ctl_kind,
    input logic         [ConnWidth-1:0] ctl_conn,
    input logic         [ SeqWidth-1:0] ctl_seq,

    input logic cur_valid,
    input logic take,
    input logic desc_valid,
    input logic cancel,

    input btw_tcp_count_t count
);

  logic past_reset;

  always_ff @(posedge clk) past_reset <= !rst_n;

  // AXI4-Stream source rules and no underrun
  assert property (@(posedge clk) !rst_n |=> !mac_tx_tvalid)
  else $error("btw_tcp_tx_chk: tvalid in reset");

  assert property (@(posedge clk) rst_n && past_reset |-> !mac_tx_tvalid)
  else $error("btw_tcp_tx_chk: tvalid in the first cycle after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && !mac_tx_tready |=> mac_tx_tvalid && $stable(
      {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, mac_tx_tuser}
  ))
  else $error("btw_tcp_tx_chk: beat changed or withdrawn before it moved");

  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && !mac_tx_tlast |=> mac_tx_tvalid)
  else $error("btw_tcp_tx_chk: tvalid dropped inside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && !mac_tx_tlast |-> mac_tx_tkeep == 8'hff && !mac_tx_tuser)
  else $error("btw_tcp_tx_chk: partial beat or tuser before the last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      mac_tx_tvalid && mac_tx_tlast |-> mac_tx_tkeep[0] && (mac_tx_tkeep & (mac_tx_tkeep + 1'b1)) == '0)
  else $error("btw_tcp_tx_chk: tkeep %h not contiguous from lane 0", mac_tx_tkeep);

  // the builder takes one frame at a time, from a descriptor that is not being cancelled
  assert property (@(posedge clk) disable iff (!rst_n) take |-> desc_valid && !cur_valid && !cancel)
  else $error("btw_tcp_tx_chk: frame taken while another is being built");

  assert property (@(posedge clk) disable iff (!rst_n) cur_valid |-> mac_tx_tvalid)
  else $error("btw_tcp_tx_chk: frame in progress with nothing presented");

  // slot offers and claims
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_offer && resend_offer |-> msg_offer_slot != resend_offer_slot)
  else $error("btw_tcp_tx_chk: one slot offered to both writers");

  assert property (@(posedge clk) disable iff (!rst_n) msg_claim |-> msg_offer)
  else $error("btw_tcp_tx_chk: message writer claimed without an offer");

  assert property (@(posedge clk) disable iff (!rst_n) resend_claim |-> resend_offer)
  else $error("btw_tcp_tx_chk: send buffer claimed without an offer");

  assert property (@(posedge clk) disable iff (!rst_n)
      msg_claim |=> !(msg_offer && msg_offer_slot == $past(
      msg_offer_slot
  )) && !(resend_offer && resend_offer_slot == $past(
      msg_offer_slot
  )))
  else $error("btw_tcp_tx_chk: slot offered in the cycle after its claim");

  assert property (@(posedge clk) disable iff (!rst_n)
      resend_claim |=> !(msg_offer && msg_offer_slot == $past(
      resend_offer_slot
  )) && !(resend_offer && resend_offer_slot == $past(
      resend_offer_slot
  )))
  else $error("btw_tcp_tx_chk: slot offered in the cycle after its claim");

  assert property (@(posedge clk) disable iff (!rst_n)
      resend_claim && (resend_claim_kind == SlotNew || resend_claim_kind == SlotProbe) |->
      sch[resend_claim_conn] == resend_claim_seq)
  else $error("btw_tcp_tx_chk: new data or probe claimed away from SCH");

  // MAX never passes SCH on an open connection
  for (genvar c = 0; c < NumConns; c++) begin : g_conn
    assert property (@(posedge clk) disable iff (!rst_n) state[c] != StClosed && $past(
        state[c] != StClosed
    ) |-> seq_le(
        max[c], sch[c]
    ))
    else $error("btw_tcp_tx_chk: connection %0d MAX %h beyond SCH %h", c, max[c], sch[c]);
  end

  // control requests are held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      {ctl_kind, ctl_conn, ctl_seq}
  ))
  else $error("btw_tcp_tx_chk: control request changed before it was taken");

  // counters: the unit's own fields only, and a frame count only at a last beat
  btw_tcp_count_t own_fields;

  always_comb begin
    own_fields = '0;
    own_fields.tx_frames = 1'b1;
    own_fields.tx_error_frames = 1'b1;
    own_fields.tx_retrans = 1'b1;
    own_fields.tx_ctl_frames = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (count & ~own_fields) == '0)
  else $error("btw_tcp_tx_chk: count field outside the transmit unit's own");

  assert property (@(posedge clk) disable iff (!rst_n)
      count.tx_frames || count.tx_error_frames |-> $past(
      mac_tx_tvalid && mac_tx_tready && mac_tx_tlast
  ))
  else $error("btw_tcp_tx_chk: frame counted without a last beat");

endmodule
