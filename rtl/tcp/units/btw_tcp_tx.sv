module btw_tcp_tx
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [DataWidth-1:0] mac_tx_tdata,
    output logic [KeepWidth-1:0] mac_tx_tkeep,
    output logic                 mac_tx_tvalid,
    input  logic                 mac_tx_tready,
    output logic                 mac_tx_tlast,
    output logic                 mac_tx_tuser,

    btw_tcp_view_if.tx     view,
    btw_tcp_slot_if.tx     slot_msg,
    btw_tcp_slot_if.tx     slot_resend,
    btw_tcp_ctl_if.tx      ctl,
    output btw_tcp_count_t count
);

  // nothing moves in reset or in the first cycle after it
  logic run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // per-connection send state
  logic [NumConns-1:0][SeqWidth-1:0] sch;
  logic [NumConns-1:0][SeqWidth-1:0] max;
  logic [NumConns-1:0] fin_sent;
  logic [NumConns-1:0][3:0] ack_sent;

  assign view.sch = sch;
  assign view.max = max;
  assign view.ack_sent = ack_sent;

  // slots
  logic [NumSlots-1:0] slot_ready;
  logic [NumSlots-1:0] slot_void;
  logic [NumSlots-1:0] slot_waiting;
  logic [NumSlots-1:0] slot_newer;
  logic [NumSlots-1:0] slot_held;
  btw_tcp_slot_kind_e [NumSlots-1:0] slot_kind;
  logic [NumSlots-1:0][ConnWidth-1:0] slot_conn;
  logic [NumSlots-1:0][SeqWidth-1:0] slot_seq;
  logic [NumSlots-1:0][MsgLenWidth-1:0] slot_length;
  logic [NumSlots-1:0][SumWidth-1:0] slot_sum;
  logic pick;
  logic [SlotIdWidth-1:0] pick_slot;
  logic cancel;
  logic [SlotIdWidth-1:0] cancel_slot;
  logic release_valid;
  logic [SlotIdWidth-1:0] release_slot;
  logic [NumSlots-1:0] rd_en;
  logic [SlotIndexWidth-1:0] rd_index;
  logic [NumSlots-1:0][DataWidth-1:0] rd_data;
  logic commit_now;
  logic abort_now;
  logic held_drop;

  // send pointer moves
  logic grant_valid;
  logic [ConnWidth-1:0] grant_conn;
  logic [SeqWidth-1:0] grant_sch;
  logic claim_valid;
  logic [ConnWidth-1:0] claim_conn;
  logic [SeqWidth-1:0] claim_sch;
  logic abort_valid;
  logic [ConnWidth-1:0] abort_conn;
  logic [SeqWidth-1:0] abort_sch;
  logic drop_valid;
  logic [ConnWidth-1:0] drop_conn;
  logic [SeqWidth-1:0] drop_sch;
  logic stretch_valid;
  logic [ConnWidth-1:0] stretch_conn;
  logic [SeqWidth-1:0] stretch_sch;

  btw_tcp_tx_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .slot_msg     (slot_msg),
      .slot_resend  (slot_resend),
      .takes        (view.takes),
      .una          (view.una),
      .snd_wnd      (view.snd_wnd),
      .state        (view.state),
      .open_valid   (view.open_valid),
      .open_conn    (view.open_conn),
      .sch          (sch),
      .slot_ready   (slot_ready),
      .slot_void    (slot_void),
      .slot_waiting (slot_waiting),
      .slot_newer   (slot_newer),
      .slot_held    (slot_held),
      .slot_kind    (slot_kind),
      .slot_conn    (slot_conn),
      .slot_seq     (slot_seq),
      .slot_length  (slot_length),
      .slot_sum     (slot_sum),
      .pick         (pick),
      .pick_slot    (pick_slot),
      .cancel       (cancel),
      .cancel_slot  (cancel_slot),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .rd_en        (rd_en),
      .rd_index     (rd_index),
      .rd_data      (rd_data),
      .commit_now   (commit_now),
      .abort_now    (abort_now),
      .held_drop    (held_drop),
      .grant_valid  (grant_valid),
      .grant_conn   (grant_conn),
      .grant_sch    (grant_sch),
      .claim_valid  (claim_valid),
      .claim_conn   (claim_conn),
      .claim_sch    (claim_sch),
      .abort_valid  (abort_valid),
      .abort_conn   (abort_conn),
      .abort_sch    (abort_sch),
      .drop_valid   (drop_valid),
      .drop_conn    (drop_conn),
      .drop_sch     (drop_sch),
      .msg_pending  (view.msg_pending)
  );

  // scheduler
  logic wire_busy;
  logic wire_moves_max;
  logic desc_valid;
  logic [ConnWidth-1:0] desc_conn;
  logic desc_data;
  logic [SlotIdWidth-1:0] desc_slot;
  logic [5:0] desc_flags;
  logic desc_from_ctl;
  logic desc_seq_from_max;
  logic [SeqWidth-1:0] desc_seq;
  logic take;

  logic [ConnWidth-1:0] cur_conn;
  logic cur_data;
  logic cur_retrans;
  logic cur_from_ctl;
  logic [5:0] cur_flags;
  logic [SeqWidth-1:0] cur_end_seq;

  btw_tcp_tx_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .ctl_valid        (ctl.valid),
      .ctl_ready        (ctl.ready),
      .ctl_kind         (ctl.kind),
      .ctl_conn         (ctl.conn_id),
      .ctl_seq          (ctl.seq),
      .slot_ready       (slot_ready),
      .slot_void        (slot_void),
      .slot_waiting     (slot_waiting),
      .slot_newer       (slot_newer),
      .slot_kind        (slot_kind),
      .slot_conn        (slot_conn),
      .ack_req          (view.ack_req),
      .ack_sent         (ack_sent),
      .state            (view.state),
      .wire_busy        (wire_busy),
      .wire_conn        (cur_conn),
      .wire_moves_max   (wire_moves_max),
      .pick             (pick),
      .pick_slot        (pick_slot),
      .cancel           (cancel),
      .cancel_slot      (cancel_slot),
      .desc_valid       (desc_valid),
      .desc_conn        (desc_conn),
      .desc_data        (desc_data),
      .desc_slot        (desc_slot),
      .desc_flags       (desc_flags),
      .desc_from_ctl    (desc_from_ctl),
      .desc_seq_from_max(desc_seq_from_max),
      .desc_seq         (desc_seq),
      .take             (take)
  );

  // frame builder
  btw_tcp_tx_frame u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .mac_tx_tdata     (mac_tx_tdata),
      .mac_tx_tkeep     (mac_tx_tkeep),
      .mac_tx_tvalid    (mac_tx_tvalid),
      .mac_tx_tready    (mac_tx_tready),
      .mac_tx_tlast     (mac_tx_tlast),
      .mac_tx_tuser     (mac_tx_tuser),
      .desc_valid       (desc_valid),
      .desc_conn        (desc_conn),
      .desc_data        (desc_data),
      .desc_slot        (desc_slot),
      .desc_flags       (desc_flags),
      .desc_from_ctl    (desc_from_ctl),
      .desc_seq_from_max(desc_seq_from_max),
      .desc_seq         (desc_seq),
      .cancel           (cancel),
      .take             (take),
      .slot_kind        (slot_kind),
      .slot_seq         (slot_seq),
      .slot_length      (slot_length),
      .slot_sum         (slot_sum),
      .slot_held        (slot_held),
      .rd_en            (rd_en),
      .rd_index         (rd_index),
      .rd_data          (rd_data),
      .release_valid    (release_valid),
      .release_slot     (release_slot),
      .commit_now       (commit_now),
      .abort_now        (abort_now),
      .held_drop        (held_drop),
      .stretch_valid    (stretch_valid),
      .stretch_conn     (stretch_conn),
      .stretch_sch      (stretch_sch),
      .cfg              (view.cfg),
      .rcv_nxt          (view.rcv_nxt),
      .max              (max),
      .fin_sent         (fin_sent),
      .max_frame        (view.max_frame),
      .wire_busy        (wire_busy),
      .wire_moves_max   (wire_moves_max),
      .cur_conn         (cur_conn),
      .cur_data         (cur_data),
      .cur_retrans      (cur_retrans),
      .cur_from_ctl     (cur_from_ctl),
      .cur_flags        (cur_flags),
      .cur_end_seq      (cur_end_seq)
  );

  // frame ends
  logic frame_done;
  logic frame_good;

  assign frame_done = mac_tx_tvalid && mac_tx_tready && mac_tx_tlast;
  assign frame_good = frame_done && !mac_tx_tuser;

  // SCH: open first, then the moves back, then the grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sch <= '0;
      max <= '0;
      fin_sent <= '0;
      ack_sent <= '0;
    end else begin
      for (int c = 0; c < NumConns; c++) begin
        if (view.open_valid && view.open_conn == ConnWidth'(c)) begin
          sch[c] <= view.cfg[c].iss + 1'b1;
          max[c] <= view.cfg[c].iss + 1'b1;
          fin_sent[c] <= 1'b0;
          ack_sent[c] <= view.ack_req[c];
        end else begin
          if (abort_valid && abort_conn == ConnWidth'(c)) sch[c] <= abort_sch;
          else if (stretch_valid && stretch_conn == ConnWidth'(c)) sch[c] <= stretch_sch;
          else if (drop_valid && drop_conn == ConnWidth'(c)) sch[c] <= drop_sch;
          else if (grant_valid && grant_conn == ConnWidth'(c)) sch[c] <= grant_sch;
          else if (claim_valid && claim_conn == ConnWidth'(c)) sch[c] <= claim_sch;

          if (frame_good && cur_data && cur_conn == ConnWidth'(c) && seq_lt(max[c], cur_end_seq)) begin
            max[c] <= cur_end_seq;
          end
          if (frame_good && cur_flags[FlagFin] && cur_conn == ConnWidth'(c)) fin_sent[c] <= 1'b1;
          if (take && desc_flags[FlagAck] && desc_conn == ConnWidth'(c)) ack_sent[c] <= view.ack_req[c];
        end
      end
    end
  end

  // counters and control frame reports, the cycle after the last beat moves
  logic [3:0] frame_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
      ctl.sent <= 1'b0;
      ctl.sent_conn <= '0;
    end else begin
      frame_count <= {
        frame_good,
        frame_done && mac_tx_tuser,
        frame_good && cur_retrans,
        frame_good && !cur_data
      };
      ctl.sent <= frame_done && cur_from_ctl;
      ctl.sent_conn <= cur_conn;
    end
  end

  always_comb begin
    count = '0;
    count.tx_frames = frame_count[3];
    count.tx_error_frames = frame_count[2];
    count.tx_retrans = frame_count[1];
    count.tx_ctl_frames = frame_count[0];
  end

endmodule
