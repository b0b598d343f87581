module btw_tcp_rx_chk
  import btw_tcp_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                mac_rx_tvalid,
    input logic                                                mac_rx_tready,
    input logic                                                mac_rx_tlast,
    input logic           [       DataWidth-1:0]               m_rx_tdata,
    input logic           [       KeepWidth-1:0]               m_rx_tkeep,
    input logic                                                m_rx_tvalid,
    input logic                                                m_rx_tready,
    input logic                                                m_rx_tlast,
    input logic                                                m_rx_tuser,
    input logic           [       ConnWidth-1:0]               m_rx_tdest,
    input logic                                                seg_valid,
    input btw_tcp_seg_t                                        seg,
    input btw_tcp_count_t                                      count,
    input logic           [        NumConns-1:0][SeqWidth-1:0] rcv_nxt,
    input logic           [        NumConns-1:0][         3:0] ack_req,
    input logic                                                open_valid,
    input logic           [       ConnWidth-1:0]               open_conn,
    input logic                                                push,
    input logic           [RxFifoCountWidth-1:0]               fifo_free
);

  // frames the unit must judge: the MAC beats after the hunt that follows a reset
  logic hunt;
  logic frame_end;
  logic verdict;
  logic first_out;

  always_ff @(posedge clk) begin
    if (!rst_n) hunt <= 1'b1;
    else if (!mac_rx_tvalid || mac_rx_tlast) hunt <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) first_out <= 1'b1;
    else if (m_rx_tvalid && m_rx_tready) first_out <= 1'b0;
  end

  assign frame_end = mac_rx_tvalid && mac_rx_tready && mac_rx_tlast && !hunt;
  assign verdict = count.rx_frames || count.rx_drop_mac || count.rx_drop_ip || count.rx_drop_tcp
      || count.rx_drop_match;

  // reset
  a_mac_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !mac_rx_tready)
  else $error("btw_tcp_rx_chk: mac_rx_tready high in the first cycle after reset");

  a_mac_ready_high :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> mac_rx_tready)
  else $error("btw_tcp_rx_chk: mac_rx_tready low outside reset");

  a_m_rx_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_rx_tvalid)
  else $error("btw_tcp_rx_chk: m_rx_tvalid in the first cycle after reset");

  a_no_summary_after_reset :
  assert property (@(posedge clk) !rst_n |=> !seg_valid && count == '0)
  else $error("btw_tcp_rx_chk: summary or count in the first cycle after reset");

  // m_rx
  a_m_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid && !m_rx_tready |=> m_rx_tvalid
      && $stable(
      {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tuser, m_rx_tdest}
  ))
  else $error("btw_tcp_rx_chk: m_rx beat changed before it moved");

  a_m_rx_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid |-> m_rx_tkeep != '0
      && (m_rx_tkeep & (m_rx_tkeep + 1'b1)) == '0 && (m_rx_tlast || m_rx_tkeep == '1))
  else $error("btw_tcp_rx_chk: m_rx tkeep %h", m_rx_tkeep);

  a_m_rx_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid |-> !$isunknown(
      {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tuser, m_rx_tdest}
  ))
  else $error("btw_tcp_rx_chk: unknown m_rx beat");

  a_discard_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid && first_out |-> m_rx_tlast
      && m_rx_tuser && m_rx_tkeep == 8'h01 && m_rx_tdest == '0 && m_rx_tdata == '0)
  else $error("btw_tcp_rx_chk: the first m_rx beat after reset is not the discard beat");

  a_discard_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_tvalid && m_rx_tuser |-> m_rx_tlast)
  else $error("btw_tcp_rx_chk: discard flag without tlast");

  // delivery FIFO
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_free != '0)
  else $error("btw_tcp_rx_chk: push into a full m_rx FIFO");

  a_fifo_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_free <= RxFifoCountWidth'(RxFifoEntries))
  else $error("btw_tcp_rx_chk: m_rx FIFO free count %0d", fifo_free);

  // one verdict per frame, 2 cycles after its tlast beat, by one row
  a_verdict_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> ##2 verdict)
  else $error("btw_tcp_rx_chk: no verdict 2 cycles after a frame's tlast beat");

  a_verdict_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) verdict |-> $past(frame_end, 2))
  else $error("btw_tcp_rx_chk: verdict without a frame");

  a_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {count.rx_frames, count.rx_drop_mac, count.rx_drop_ip, count.rx_drop_tcp, count.rx_drop_match}
  ))
  else $error("btw_tcp_rx_chk: more than one verdict row counted");

  a_late_drops_good :
  assert property (@(posedge clk) disable iff (!rst_n) count.rx_drop_seq || count.rx_drop_fifo
      |-> count.rx_frames && !(count.rx_drop_seq && count.rx_drop_fifo))
  else $error("btw_tcp_rx_chk: sequence or FIFO drop without a good verdict");

  a_summary_per_good :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> count.rx_frames
      && !count.rx_drop_fifo)
  else $error("btw_tcp_rx_chk: summary without a good verdict");

  a_good_has_summary :
  assert property (@(posedge clk) disable iff (!rst_n) count.rx_frames && !count.rx_drop_seq
      && !count.rx_drop_fifo |-> seg_valid)
  else $error("btw_tcp_rx_chk: good frame without a summary");

  a_seq_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n) count.rx_drop_seq |-> !seg_valid
      || seg.kind == SegOutOfOrder)
  else $error("btw_tcp_rx_chk: sequence drop with a %s summary", seg.kind.name());

  a_summary_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seg_valid, count, mac_rx_tready, m_rx_tvalid, rcv_nxt, ack_req}
  ) && (!seg_valid || !$isunknown(
      seg
  )))
  else $error("btw_tcp_rx_chk: unknown summary, count or receive state");

  a_own_counters :
  assert property (@(posedge clk) disable iff (!rst_n) {count.msg_commit, count.msg_abort,
      count.msg_rej_conn, count.msg_rej_length, count.msg_grammar, count.msg_lone_abort,
      count.tx_frames, count.tx_error_frames, count.tx_retrans, count.tx_ctl_frames,
      count.buf_corr, count.buf_uncorr} == '0)
  else $error("btw_tcp_rx_chk: a counter of another unit pulsed");

  // receive state moves only at a verdict
  for (genvar c = 0; c < NumConns; c++) begin : g_conn
    logic advances;
    logic acks;

    assign advances = seg_valid && seg.conn == ConnWidth'(c)
        && (seg.kind == SegSynAck || seg.kind == SegInOrder);
    assign acks = seg_valid && seg.conn == ConnWidth'(c)
        && (seg.kind == SegSynAck || seg.kind == SegInOrder || seg.kind == SegOutOfOrder);

    a_rcv_nxt_at_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        rcv_nxt[c]
    ) |-> advances || $past(
        open_valid && open_conn == ConnWidth'(c)
    ))
    else $error("btw_tcp_rx_chk: RCV.NXT of connection %0d moved outside a verdict", c);

    a_ack_req_step :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        ack_req[c]
    ) |-> acks && ack_req[c] == $past(
        ack_req[c]
    ) + 1'b1)
    else $error("btw_tcp_rx_chk: ACK request of connection %0d stepped wrongly", c);

    a_ack_req_asked :
    assert property (@(posedge clk) disable iff (!rst_n) acks |-> $changed(ack_req[c]))
    else $error("btw_tcp_rx_chk: no ACK request for connection %0d", c);
  end

endmodule
