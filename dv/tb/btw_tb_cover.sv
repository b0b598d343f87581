// cover points of the test plan, reached by name in the design under test
module btw_tb_cover;
  import btw_pkg::*;
  import btw_tb_pkg::btw_model_lot_field;

  typedef struct {
    bit     line;
    longint cycle;
  } btw_tb_cover_record_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  assign clk   = tb.clk;
  assign rst_n = tb.ctl.rst_n;
  assign cycle = tb.ctl.cycle;

  // receive ports and counter strobes, line A then line B
  logic [1:0][63:0] rx_data;
  logic [1:0] rx_beat;
  logic [1:0] rx_last;
  logic [1:0][RxCounters-1:0] rx_count;

  assign rx_data[0]  = tb.u_dut.rxa_tdata;
  assign rx_data[1]  = tb.u_dut.rxb_tdata;
  assign rx_beat[0]  = tb.u_dut.rxa_tvalid && tb.u_dut.rxa_tready;
  assign rx_beat[1]  = tb.u_dut.rxb_tvalid && tb.u_dut.rxb_tready;
  assign rx_last[0]  = tb.u_dut.rxa_tlast;
  assign rx_last[1]  = tb.u_dut.rxb_tlast;
  assign rx_count[0] = tb.u_dut.rx_cnt_a;
  assign rx_count[1] = tb.u_dut.rx_cnt_b;

  // tag and record count of each line's frame, from its header beats
  int beats[2];
  bit vlan[2];
  bit vlan_last[2];
  int records[2];
  int records_last[2];

  always_ff @(posedge clk) begin
    for (int line = 0; line < 2; line++) begin
      if (rst_n !== 1'b1) begin
        beats[line] <= 0;
      end else if (rx_beat[line]) begin
        beats[line] <= rx_last[line] ? 0 : beats[line] + 1;
        if (beats[line] == 1) vlan[line] <= rx_data[line][47:32] == 16'h0081;
        if (beats[line] == 6 && !vlan[line])
          records[line] <= {rx_data[line][55:48], rx_data[line][63:56]};
        if (beats[line] == 7 && vlan[line])
          records[line] <= {rx_data[line][23:16], rx_data[line][31:24]};
        if (rx_last[line]) begin
          vlan_last[line] <= vlan[line];
          records_last[line] <= records[line];
        end
      end
    end
  end

  // A record's counter strobe trails its beat by a few cycles, so a strobe
  // early in a frame belongs to the frame before.
  logic [1:0] record_issued;
  logic [1:0] record_vlan;
  logic [1:0] frame_good;
  logic [1:0] frame_failed;

  always_comb begin
    for (int line = 0; line < 2; line++) begin
      record_issued[line] = rx_count[line][CNT_RX_RECORDS];
      record_vlan[line] = beats[line] >= 4 ? vlan[line] : vlan_last[line];
      frame_failed[line] = rx_count[line][CNT_RX_VRD_MAC_ERR] || rx_count[line][CNT_RX_VRD_LEN]
          || rx_count[line][CNT_RX_VRD_UDP_CSUM];
      frame_good[line] = rx_count[line][CNT_RX_FRAMES] && !frame_failed[line];
    end
  end

  // records
  record_lane_2_line_a :
  cover property (@(posedge clk) rst_n && record_issued[0] && !record_vlan[0]);
  record_lane_6_line_a :
  cover property (@(posedge clk) rst_n && record_issued[0] && record_vlan[0]);
  record_lane_2_line_b :
  cover property (@(posedge clk) rst_n && record_issued[1] && !record_vlan[1]);
  record_lane_6_line_b :
  cover property (@(posedge clk) rst_n && record_issued[1] && record_vlan[1]);

  // good datagrams by record count
  datagram_1_record :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 1
      || frame_good[1] && records_last[1] == 1));
  datagram_2_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 2
      || frame_good[1] && records_last[1] == 2));
  datagram_3_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 3
      || frame_good[1] && records_last[1] == 3));
  datagram_4_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 4
      || frame_good[1] && records_last[1] == 4));
  datagram_5_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 5
      || frame_good[1] && records_last[1] == 5));
  datagram_6_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 6
      || frame_good[1] && records_last[1] == 6));
  datagram_7_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 7
      || frame_good[1] && records_last[1] == 7));
  datagram_8_records :
  cover property (@(posedge clk) rst_n && (frame_good[0] && records_last[0] == 8
      || frame_good[1] && records_last[1] == 8));

  // failed verdicts
  verdict_mac_error :
  cover property (@(posedge clk) rst_n && |{
      rx_count[0][CNT_RX_VRD_MAC_ERR], rx_count[1][CNT_RX_VRD_MAC_ERR]});
  verdict_length :
  cover property (@(posedge clk) rst_n && |{rx_count[0][CNT_RX_VRD_LEN], rx_count[1][CNT_RX_VRD_LEN]});
  verdict_udp_checksum :
  cover property (@(posedge clk) rst_n && |{
      rx_count[0][CNT_RX_VRD_UDP_CSUM], rx_count[1][CNT_RX_VRD_UDP_CSUM]});

  // window outcomes
  logic [WinCounters-1:0] win_count;
  logic record_outcome;

  assign win_count = tb.u_dut.win_cnt;
  assign record_outcome = win_count[CNT_WIN_ACCEPTED] || win_count[CNT_WIN_DUPLICATE]
      || win_count[CNT_WIN_PARKED] || win_count[CNT_WIN_DISABLED];

  // Records reach the window in merge order, line A first within a cycle, and
  // each gets one outcome. A record beyond the window gets none, so entries
  // older than any merge delay are dropped.
  btw_tb_cover_record_t in_window[$];
  bit duplicate_line[2];

  always @(posedge clk) begin
    bit oldest_line;
    duplicate_line <= '{default: 1'b0};
    if (rst_n !== 1'b1) begin
      in_window.delete();
    end else begin
      while (in_window.size() > 0 && cycle - in_window[0].cycle > 64) void'(in_window.pop_front());
      if (record_outcome && in_window.size() > 0) begin
        oldest_line = in_window.pop_front().line;
        duplicate_line[oldest_line] <= win_count[CNT_WIN_DUPLICATE];
      end
      for (int line = 0; line < 2; line++)
      if (record_issued[line]) in_window.push_back('{line: line[0], cycle: cycle});
    end
  end

  duplicate_line_a :
  cover property (@(posedge clk) rst_n && duplicate_line[0]);
  duplicate_line_b :
  cover property (@(posedge clk) rst_n && duplicate_line[1]);

  // A line's frame is open from its first record to its verdict. At a failed
  // verdict, the other line's open frame decides whether a replay stays
  // pending on it or is committed at once. Line A's verdict goes first in a
  // cycle that has both.
  bit frame_open [2];
  bit other_open;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      frame_open <= '{default: 1'b0};
      other_open <= 1'b0;
    end else begin
      for (int line = 0; line < 2; line++) begin
        if (record_issued[line]) frame_open[line] <= 1'b1;
        if (rx_count[line][CNT_RX_FRAMES]) frame_open[line] <= 1'b0;
      end
      if (frame_failed[0]) other_open <= frame_open[1];
      if (frame_failed[1]) other_open <= frame_open[0] && !rx_count[0][CNT_RX_FRAMES];
    end
  end

  copy_parked :
  cover property (@(posedge clk) rst_n && win_count[CNT_WIN_PARKED]);
  replay_pending :
  cover property (@(posedge clk) rst_n && win_count[CNT_WIN_REPLAYED] && other_open);
  replay_committed :
  cover property (@(posedge clk) rst_n && win_count[CNT_WIN_REPLAYED] && !other_open);

  // session states as the host reads them
  logic [NumSessions-1:0][1:0] session_state;
  logic [NumSessions-1:0][1:0] session_state_q;
  logic [NumSessions-1:0] gap_opened;
  logic [NumSessions-1:0] gap_closed;

  assign session_state = tb.u_dut.session_state;

  always_ff @(posedge clk) session_state_q <= session_state;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      gap_opened[s] = session_state_q[s] == 2'd1 && session_state[s] == 2'd2;
      gap_closed[s] = session_state_q[s] == 2'd2 && session_state[s] == 2'd1;
    end
  end

  gap_open :
  cover property (@(posedge clk) rst_n && |gap_opened);
  gap_close :
  cover property (@(posedge clk) rst_n && |gap_closed);
  gap_timer_expiry :
  cover property (@(posedge clk) rst_n && win_count[CNT_WIN_LOST]);
  session_stale :
  cover property (@(posedge clk) rst_n && win_count[CNT_WIN_STALE]);

  // egress, with a message open from its first accepted beat to its last
  logic tx_valid;
  logic tx_ready;
  logic tx_abort;
  logic tx_last;
  bit   message_open;

  assign tx_valid = tb.u_dut.tx_tvalid;
  assign tx_ready = tb.u_dut.tx_tready;
  assign tx_last  = tb.u_dut.tx_tlast;
  assign tx_abort = tb.u_dut.tx_tlast && tb.u_dut.tx_tuser;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) message_open <= 1'b0;
    else if (tx_valid && tx_ready) message_open <= !tx_last;
  end

  egress_backpressure :
  cover property (@(posedge clk) rst_n && message_open && tx_valid && !tx_ready);
  abort_beat :
  cover property (@(posedge clk) rst_n && message_open && tx_valid && tx_ready && tx_abort);
  kill_in_message :
  cover property (@(posedge clk) rst_n && message_open && tb.u_dut.kill);

  // decisions into the order queue
  logic decision_valid;
  btw_decision_t decision;
  logic order_clipped;
  logic position_clipped;
  int mode;

  assign decision_valid = tb.u_dut.dec.valid && tb.u_dut.dec.decision.order;
  assign decision = tb.u_dut.dec.decision;

  // The clipping candidates are chosen one cycle ahead of the decision's
  // registers, so they are delayed to line up with it.
  always_ff @(posedge clk) begin
    order_clipped <= !tb.u_dut.u_lot_round.u_decide.skip_7
        && !tb.u_dut.u_lot_round.u_decide.rounded_first
        && tb.u_dut.u_lot_round.u_decide.order_cap_first;
    position_clipped <= !tb.u_dut.u_lot_round.u_decide.skip_7
        && !tb.u_dut.u_lot_round.u_decide.rounded_first
        && !tb.u_dut.u_lot_round.u_decide.order_cap_first;
  end

  // rounding mode of the decision's underlying in the reference model, a cycle later
  always @(posedge clk) begin
    if (rst_n === 1'b1 && decision_valid) mode <= int'(btw_model_lot_field(int'(decision.und), 2));
    else mode <= -1;
  end

  round_zero :
  cover property (@(posedge clk) rst_n && mode == 0);
  round_nearest :
  cover property (@(posedge clk) rst_n && mode == 1);
  round_away :
  cover property (@(posedge clk) rst_n && mode == 2);
  order_cap_clip :
  cover property (@(posedge clk) rst_n && decision_valid && order_clipped);
  position_cap_clip :
  cover property (@(posedge clk) rst_n && decision_valid && position_clipped);

  // a new decision replaces an order that is queued and has not started
  coalesce_rewrite :
  cover property (@(posedge clk) rst_n && tb.u_dut.u_hedge_q.dec_set
      && tb.u_dut.u_hedge_q.dec_queued && tb.u_dut.u_hedge_q.order_valid[decision.und]);

  // A line's records held ahead of the merge by the verdict-order interlock. Both the
  // engagements and the held cycles are counted and printed at the end of the run.
  logic [1:0] record_held;
  logic [1:0] record_held_q;
  longint hold_engaged[2];
  longint hold_cycles[2];

  assign record_held = tb.u_dut.u_seq_win.record_held;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      record_held_q <= '0;
    end else begin
      record_held_q <= record_held;
      for (int line = 0; line < 2; line++) begin
        if (record_held[line]) hold_cycles[line]++;
        if (record_held[line] && !record_held_q[line]) hold_engaged[line]++;
      end
    end
  end

  record_hold_line_a :
  cover property (@(posedge clk) rst_n && record_held[0] && !record_held_q[0]);
  record_hold_line_b :
  cover property (@(posedge clk) rst_n && record_held[1] && !record_held_q[1]);

  final
    $display(
        "record hold: line A engaged %0d times for %0d cycles, line B engaged %0d times for %0d cycles",
        hold_engaged[0],
        hold_cycles[0],
        hold_engaged[1],
        hold_cycles[1]
    );

  // memories and the event queue, as the controller counts them
  logic [EccCounters-1:0] ecc_count;

  assign ecc_count = tb.u_dut.u_ctrl.ecc_inc;

  option_single_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_OPT_CORR]);
  option_double_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_OPT_UNCORR]);
  position_single_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_POS_CORR]);
  position_double_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_POS_UNCORR]);
  lot_single_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_LOT_CORR]);
  lot_double_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_LOT_UNCORR]);
  order_single_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_ORD_CORR]);
  order_double_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_ORD_UNCORR]);
  event_single_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_EVQ_CORR]);
  event_double_flip :
  cover property (@(posedge clk) rst_n && ecc_count[CNT_ECC_EVQ_UNCORR]);
  event_queue_full :
  cover property (@(posedge clk) rst_n && tb.u_dut.u_ctrl.evq_overflow);
endmodule
