module btw_tx_build
  import btw_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           btw_ord_if.tx         ord,
           btw_dep_if.tx         dep,
           btw_hop_if.src        hop,
    input  logic                 kill,
    input  btw_tpl_cfg_t         tpl,
    output logic          [63:0] m_tdata,
    output logic          [ 7:0] m_tkeep,
    output logic                 m_tvalid,
    output logic                 m_tlast,
    output logic                 m_tuser,
    input  logic                 m_tready,
           btw_evt_if.src        evt,
    output logic                 msg_in_flight,
    output logic                 committed_inc,
    output logic                 aborted_inc
);

  localparam int BeatWidth = $clog2(TplBeats);
  localparam int BeatBytes = 8;

  // static layout of the template
  logic [TplBytes-1:0] overlay;
  logic [TplBytes-1:0][1:0] field;
  logic [TplBytes-1:0][1:0] field_byte;
  logic [BeatWidth-1:0] last_beat;
  logic [7:0] last_keep;

  // message state
  logic boot_wait;
  logic boot;
  logic active;
  btw_order_t order_q;
  logic [BeatWidth-1:0] beat_next;
  logic [UndoEntries-1:0] dep_set;
  logic abort_req;
  btw_abort_e abort_reason;

  // this cycle
  logic cur_sell;
  logic [OrderQtyWidth-1:0] cur_qty;
  logic [ClOrdIdWidth-1:0] cur_clordid;
  logic [InstrWidth-1:0] cur_instrument;
  logic [BeatWidth-1:0] cur_beat;
  logic [UndoEntries-1:0] start_set;
  logic [UndoEntries-1:0] cur_set;
  logic set_pending;
  logic set_failed;
  logic accept;
  logic out_free;
  logic final_shown;
  logic final_accept;
  logic msg_live;
  logic kill_hit;
  logic dep_hit;
  logic abort_now;
  logic load_abort;
  logic load_data;
  logic load_last;
  logic [3:0][3:0][7:0] field_bytes;
  logic [7:0] side_code;
  logic [BeatBytes-1:0][7:0] beat_data;
  logic [7:0] beat_keep;
  logic beat_is_last;

  btw_tx_layout u_layout (
      .clk       (clk),
      .side      (tpl.side),
      .qty       (tpl.qty),
      .clordid   (tpl.clordid),
      .instrument(tpl.instrument),
      .length    (tpl.length),
      .overlay   (overlay),
      .field     (field),
      .field_byte(field_byte),
      .last_beat (last_beat),
      .last_keep (last_keep)
  );

  // the order of the start cycle is taken straight from the queue
  assign cur_sell = ord.start ? ord.order.sell : order_q.sell;
  assign cur_qty = ord.start ? ord.order.qty : order_q.qty;
  assign cur_clordid = ord.start ? ord.order.clordid : order_q.clordid;
  assign cur_instrument = ord.start ? ord.order.instrument : order_q.instrument;
  assign cur_beat = ord.start ? '0 : beat_next;

  // dependency set
  for (genvar i = 0; i < UndoEntries; i++) begin : g_dep
    assign start_set[i] = dep.und[i] == ord.order.und && (dep.pending[i] || dep.failed[i]);
  end

  assign cur_set = ord.start ? start_set : dep_set;
  assign set_pending = |(cur_set & dep.pending);
  assign set_failed = |(cur_set & dep.failed);

  // egress handshake
  assign accept = m_tvalid && m_tready;
  assign out_free = !m_tvalid || m_tready;
  assign final_shown = m_tvalid && m_tlast;
  assign final_accept = accept && m_tlast;

  // a presented last beat can no longer be aborted
  assign msg_live = (active && !final_shown) || ord.start;
  assign kill_hit = kill && msg_live;
  assign dep_hit = set_failed && msg_live;
  assign abort_now = abort_req || kill_hit || dep_hit;

  assign beat_is_last = cur_beat == last_beat;
  assign load_abort = msg_live && out_free && abort_now;
  assign load_data = msg_live && out_free && !abort_now && !beat_is_last;
  assign load_last = msg_live && out_free && !abort_now && beat_is_last && !set_pending;

  // beat contents
  assign side_code = cur_sell ? tpl.sell_code : tpl.buy_code;
  assign field_bytes[0] = {4{side_code}};
  assign field_bytes[1] = cur_qty;
  assign field_bytes[2] = cur_clordid;
  assign field_bytes[3] = cur_instrument;
  assign beat_keep = beat_is_last ? last_keep : 8'hff;

  always_comb begin
    for (int j = 0; j < BeatBytes; j++) begin
      int i;
      i = BeatBytes * int'(cur_beat) + j;
      beat_data[j] = overlay[i] ? field_bytes[field[i]][field_byte[i]] : tpl.bytes[i];
      if (!beat_keep[j]) beat_data[j] = '0;
    end
  end

  // post-reset abort beat, one cycle after the reset ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boot_wait <= 1'b1;
      boot <= 1'b1;
    end else begin
      boot_wait <= 1'b0;
      if (boot && accept) boot <= 1'b0;
    end
  end

  // egress register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_tvalid <= 1'b0;
      m_tdata  <= '0;
      m_tkeep  <= '0;
      m_tlast  <= 1'b0;
      m_tuser  <= 1'b0;
    end else if ((boot && !boot_wait && !m_tvalid) || load_abort) begin
      m_tvalid <= 1'b1;
      m_tdata  <= '0;
      m_tkeep  <= 8'h01;
      m_tlast  <= 1'b1;
      m_tuser  <= 1'b1;
    end else if (load_data || load_last) begin
      m_tvalid <= 1'b1;
      m_tdata  <= beat_data;
      m_tkeep  <= beat_keep;
      m_tlast  <= load_last;
      m_tuser  <= 1'b0;
    end else if (accept) begin
      m_tvalid <= 1'b0;
    end
  end

  // message state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      order_q <= '0;
      beat_next <= '0;
      dep_set <= '0;
      abort_req <= 1'b0;
      abort_reason <= ABT_NONE;
    end else begin
      if (ord.start) active <= 1'b1;
      else if (final_accept) active <= 1'b0;

      if (ord.start) order_q <= ord.order;

      if (ord.start) beat_next <= BeatWidth'(load_data);
      else if (load_data) beat_next <= beat_next + 1'b1;

      // entries released good leave the set
      dep_set <= cur_set & (dep.pending | dep.failed);

      if (load_abort || !msg_live) abort_req <= 1'b0;
      else if (abort_now) abort_req <= 1'b1;

      if (ord.start) abort_reason <= ABT_NONE;
      if (msg_live && !abort_req && (dep_hit || kill_hit))
        abort_reason <= dep_hit ? ABT_DEP : ABT_KILL;
    end
  end

  // completion, the cycle after the last or abort beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ord.done <= 1'b0;
      ord.done_commit <= 1'b0;
      ord.done_und <= '0;
      hop.valid <= 1'b0;
      hop.op <= '0;
      evt.valid <= 1'b0;
      evt.event_data <= '0;
      committed_inc <= 1'b0;
      aborted_inc <= 1'b0;
    end else begin
      ord.done <= final_accept && !boot;
      ord.done_commit <= !m_tuser;
      ord.done_und <= order_q.und;
      hop.valid <= final_accept && !boot;
      hop.op.kind <= m_tuser ? OP_ABORT : OP_COMMIT;
      hop.op.und <= order_q.und;
      hop.op.amount <= order_q.amount;
      evt.valid <= final_accept && !boot;
      evt.event_data.w3 <= order_q.instrument;
      evt.event_data.w2 <= order_q.amount[31:0];
      evt.event_data.w1 <= order_q.clordid;
      evt.event_data.w0 <= {
        m_tuser ? EVT_MSG_ABORT : EVT_MSG_COMMIT,
        m_tuser ? {2'b00, abort_reason} : 4'h0,
        10'h000,
        order_q.und
      };
      committed_inc <= final_accept && !boot && !m_tuser;
      aborted_inc <= final_accept && !boot && m_tuser;
    end
  end

  assign ord.busy = active || boot;
  assign msg_in_flight = active || ord.start;

endmodule
