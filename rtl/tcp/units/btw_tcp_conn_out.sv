module btw_tcp_conn_out
  import btw_tcp_pkg::*;
  import btw_tcp_conn_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  btw_tcp_conn_cfg_t   [ NumConns-1:0]               cfg,
    input  logic                [ NumConns-1:0][SeqWidth-1:0] max,
    input  logic                [ NumConns-1:0]               fin_sent,
    input  logic                [ NumConns-1:0][SeqWidth-1:0] fin_seq,
    input  logic                [ NumConns-1:0]               rst_need,
    input  btw_tcp_ctl_e        [ NumConns-1:0]               rst_kind,
    input  logic                [ NumConns-1:0][SeqWidth-1:0] rst_seq,
    input  logic                [ NumConns-1:0]               ctl_need,
    input  btw_tcp_ctl_e        [ NumConns-1:0]               ctl_kind,
    input  logic                [ NumConns-1:0]               stop_need,
    input  btw_tcp_stop_e       [ NumConns-1:0]               stop_kind,
    input  logic                [ NumConns-1:0]               stop_busy,
    input  logic                                              seg_evt_valid,
    input  btw_tcp_event_t                                    seg_evt,
    input  logic                                              closed_evt_valid,
    input  btw_tcp_event_t                                    closed_evt,
    output logic                                              ctl_taken,
    output logic                [ConnWidth-1:0]               ctl_taken_conn,
    output logic                                              ctl_taken_rst,
    output logic                                              stop_taken,
    output logic                [ConnWidth-1:0]               stop_taken_conn,
    output logic                                              evt_lost,
           btw_tcp_ctl_if.conn                                ctl,
           btw_tcp_stop_if.conn                               stop,
           btw_tcp_evt_if.src                                 evt
);

  localparam int EvtCountWidth = $clog2(EvtQueueDepth + 1);

  // control frames
  logic ctl_found;
  logic [ConnWidth-1:0] ctl_conn;
  logic ctl_valid_q;
  btw_tcp_ctl_e ctl_kind_q;
  logic [ConnWidth-1:0] ctl_conn_q;
  logic [SeqWidth-1:0] ctl_seq_q;
  btw_tcp_ctl_e pick_kind;
  logic [SeqWidth-1:0] pick_seq;

  // stop requests
  logic stop_found;
  logic [ConnWidth-1:0] stop_conn;
  logic stop_valid_q;
  btw_tcp_stop_e stop_kind_q;
  logic [ConnWidth-1:0] stop_conn_q;

  // events
  logic evq_full;
  logic evq_empty;
  logic evq_pop;
  btw_tcp_event_t evq_head;
  // verilator lint_off UNUSEDSIGNAL
  // the depth is checked by the FIFO's own checker
  logic [EvtCountWidth-1:0] evq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic evt_valid_q;
  btw_tcp_event_t evt_q;

  // an RST goes ahead of the connection's other control frame
  btw_tcp_conn_rr #(
      .Width(NumConns)
  ) u_ctl_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rst_need | ctl_need),
      .advance(ctl_taken),
      .found  (ctl_found),
      .grant  (ctl_conn)
  );

  assign ctl_taken = ctl_found && !ctl_valid_q;
  assign ctl_taken_conn = ctl_conn;
  assign ctl_taken_rst = rst_need[ctl_conn];

  always_comb begin
    pick_kind = rst_need[ctl_conn] ? rst_kind[ctl_conn] : ctl_kind[ctl_conn];
    case (pick_kind)
      CtlSyn:  pick_seq = cfg[ctl_conn].iss;
      CtlFin:  pick_seq = fin_seq[ctl_conn];
      CtlAck:  pick_seq = max[ctl_conn] + SeqWidth'(fin_sent[ctl_conn]);
      default: pick_seq = rst_seq[ctl_conn];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_q <= 1'b0;
      ctl_kind_q  <= CtlAck;
      ctl_conn_q  <= '0;
      ctl_seq_q   <= '0;
    end else if (ctl_taken) begin
      ctl_valid_q <= 1'b1;
      ctl_kind_q  <= pick_kind;
      ctl_conn_q  <= ctl_conn;
      ctl_seq_q   <= pick_seq;
    end else if (ctl.ready) begin
      ctl_valid_q <= 1'b0;
    end
  end

  assign ctl.valid = ctl_valid_q;
  assign ctl.kind = ctl_kind_q;
  assign ctl.conn_id = ctl_conn_q;
  assign ctl.seq = ctl_seq_q;

  // one stop in flight for each connection
  btw_tcp_conn_rr #(
      .Width(NumConns)
  ) u_stop_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(stop_need & ~stop_busy),
      .advance(stop_taken),
      .found  (stop_found),
      .grant  (stop_conn)
  );

  assign stop_taken = stop_found && !stop_valid_q;
  assign stop_taken_conn = stop_conn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid_q <= 1'b0;
      stop_kind_q  <= StopClosed;
      stop_conn_q  <= '0;
    end else if (stop_taken) begin
      stop_valid_q <= 1'b1;
      stop_kind_q  <= stop_kind[stop_conn];
      stop_conn_q  <= stop_conn;
    end else if (stop.ready) begin
      stop_valid_q <= 1'b0;
    end
  end

  assign stop.valid = stop_valid_q;
  assign stop.kind = stop_kind_q;
  assign stop.conn_id = stop_conn_q;

  // a CLOSED event goes out at once, and segment events wait behind it
  btw_fifo #(
      .Width($bits(btw_tcp_event_t)),
      .Depth(EvtQueueDepth)
  ) u_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (seg_evt_valid),
      .push_data(seg_evt),
      .full     (evq_full),
      .pop      (evq_pop),
      .pop_data (evq_head),
      .empty    (evq_empty),
      .count    (evq_count)
  );

  assign evq_pop  = !closed_evt_valid && !evq_empty;
  assign evt_lost = seg_evt_valid && evq_full && !evq_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else begin
      evt_valid_q <= closed_evt_valid || evq_pop;
      evt_q <= closed_evt_valid ? closed_evt : evq_head;
    end
  end

  assign evt.valid = evt_valid_q;
  assign evt.event_data = evt_q;

endmodule
