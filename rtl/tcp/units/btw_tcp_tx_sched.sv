module btw_tcp_tx_sched
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input  logic                         ctl_valid,
    output logic                         ctl_ready,
    input  btw_tcp_ctl_e                 ctl_kind,
    input  logic         [ConnWidth-1:0] ctl_conn,
    input  logic         [ SeqWidth-1:0] ctl_seq,

    input logic               [NumSlots-1:0]                slot_ready,
    input logic               [NumSlots-1:0]                slot_void,
    input logic               [NumSlots-1:0]                slot_waiting,
    input logic               [NumSlots-1:0]                slot_newer,
    input btw_tcp_slot_kind_e [NumSlots-1:0]                slot_kind,
    input logic               [NumSlots-1:0][ConnWidth-1:0] slot_conn,

    input logic           [NumConns-1:0][3:0] ack_req,
    input logic           [NumConns-1:0][3:0] ack_sent,
    input btw_tcp_state_e [NumConns-1:0]      state,

    input logic                 wire_busy,
    input logic [ConnWidth-1:0] wire_conn,
    input logic                 wire_moves_max,

    output logic                   pick,
    output logic [SlotIdWidth-1:0] pick_slot,
    output logic                   cancel,
    output logic [SlotIdWidth-1:0] cancel_slot,

    output logic                   desc_valid,
    output logic [  ConnWidth-1:0] desc_conn,
    output logic                   desc_data,
    output logic [SlotIdWidth-1:0] desc_slot,
    output logic [            5:0] desc_flags,
    output logic                   desc_from_ctl,
    output logic                   desc_seq_from_max,
    output logic [   SeqWidth-1:0] desc_seq,
    input  logic                   take
);

  localparam int NumKinds = 3;
  localparam int KindData = 0;
  localparam int KindCtl = 1;
  localparam int KindAck = 2;
  localparam int CtlFifoDepth = 4;
  localparam int CtlEntryWidth = $bits(btw_tcp_ctl_e) + ConnWidth + SeqWidth;

  localparam logic [5:0] FlagsData = 6'b011000;
  localparam logic [5:0] FlagsAck = 6'b010000;
  localparam logic [5:0] FlagsSyn = 6'b000010;
  localparam logic [5:0] FlagsFin = 6'b010001;
  localparam logic [5:0] FlagsRst = 6'b000100;
  localparam logic [5:0] FlagsRstAck = 6'b010100;

  // control requests
  logic ctl_full;
  logic ctl_empty;
  logic ctl_pop;
  logic [CtlEntryWidth-1:0] ctl_head;
  btw_tcp_ctl_e head_kind;
  logic [ConnWidth-1:0] head_conn;
  logic [SeqWidth-1:0] head_seq;
  logic head_from_max;

  assign ctl_ready = run && !ctl_full;

  // the count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  btw_fifo #(
      .Width(CtlEntryWidth),
      .Depth(CtlFifoDepth)
  ) u_ctl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ctl_valid && ctl_ready),
      .push_data({ctl_kind, ctl_conn, ctl_seq}),
      .full     (ctl_full),
      .pop      (ctl_pop),
      .pop_data (ctl_head),
      .empty    (ctl_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_kind, head_conn, head_seq} = ctl_head;
  assign head_from_max = head_kind == CtlRstAck || head_kind == CtlAck;

  // A pure ACK or RST carries MAX, so it waits while a frame that can move
  // MAX or send the FIN for its connection is queued or on the wire.
  logic [NumConns-1:0] max_moving;

  for (genvar c = 0; c < NumConns; c++) begin : g_moving
    assign max_moving[c] = (wire_busy && wire_moves_max && wire_conn == c) ||
        (desc_valid && (desc_data || desc_flags[FlagFin]) && desc_conn == c);
  end

  // Data frames of one connection leave in the order their slots were
  // claimed. They also stand back for a control frame of their connection
  // that waits on MAX, or back-to-back data would keep it waiting for ever,
  // but only while the control kind holds the turn ahead of data. Otherwise
  // the pure ACKs could pass a data frame that was already due.
  logic [NumKinds-1:0][NumKinds-1:0] ahead;
  logic [NumKinds-1:0][NumKinds-1:0] ahead_before;
  logic [NumSlots-1:0] data_ok;
  logic data_slot;
  logic ctl_waits_max;

  assign ctl_waits_max = !ctl_empty && head_from_max && ahead[KindCtl][KindData];

  for (genvar s = 0; s < NumSlots; s++) begin : g_data
    assign data_ok[s] = slot_ready[s] && !slot_void[s] &&
        !(slot_newer[s] && slot_waiting[1-s] && slot_conn[1-s] == slot_conn[s]) &&
        !(ctl_waits_max && head_conn == slot_conn[s]);
  end

  always_comb begin
    if (data_ok[0] && data_ok[1]) begin
      if ((slot_kind[0] == SlotMessage) != (slot_kind[1] == SlotMessage)) begin
        data_slot = slot_kind[1] == SlotMessage;
      end else begin
        data_slot = slot_newer[0];
      end
    end else begin
      data_slot = data_ok[1];
    end
  end

  // pure ACKs, round robin over connections
  logic [NumConns-1:0] ack_ok;
  logic [ConnWidth-1:0] ack_next;
  logic [ConnWidth-1:0] ack_conn;
  logic ack_any;

  for (genvar c = 0; c < NumConns; c++) begin : g_ack
    assign ack_ok[c] = ack_req[c] != ack_sent[c] && state[c] != StClosed && !max_moving[c] &&
        !(desc_valid && desc_flags[FlagAck] && desc_conn == c);
  end

  always_comb begin
    ack_any  = 1'b0;
    ack_conn = '0;
    for (int i = NumConns - 1; i >= 0; i--) begin
      logic [ConnWidth-1:0] c;
      c = ack_next + ConnWidth'(i);
      if (ack_ok[c]) begin
        ack_any  = 1'b1;
        ack_conn = c;
      end
    end
  end

  // kinds are served least recently served first, so no kind waits behind
  // more than two frames of the others
  logic [NumKinds-1:0] kind_waiting;
  logic [NumKinds-1:0] kind_pick;
  logic ctl_blocked;
  logic load;

  // A control frame that waits on MAX keeps its turn. When its turn comes,
  // nothing is loaded until the frame that moves MAX has left, because other
  // kinds passing it in the meantime would break the bound.
  assign ctl_blocked = head_from_max && max_moving[head_conn];

  assign kind_waiting[KindData] = |data_ok;
  assign kind_waiting[KindCtl]  = !ctl_empty;
  assign kind_waiting[KindAck]  = ack_any;

  always_comb begin
    for (int k = 0; k < NumKinds; k++) begin
      kind_pick[k] = kind_waiting[k];
      for (int j = 0; j < NumKinds; j++) begin
        if (j != k && kind_waiting[j] && ahead[j][k]) kind_pick[k] = 1'b0;
      end
    end
  end

  assign load = run && !desc_valid && |kind_waiting && !(kind_pick[KindCtl] && ctl_blocked);
  assign ctl_pop = load && kind_pick[KindCtl];
  assign pick = load && kind_pick[KindData];
  assign pick_slot = data_slot;

  assign cancel = desc_valid && desc_data && slot_void[desc_slot];
  assign cancel_slot = desc_slot;

  // A data frame cancelled before it starts gives its kind the turn back,
  // because the frames of other kinds sent meanwhile count against it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumKinds; k++) begin
        for (int j = 0; j < NumKinds; j++) begin
          ahead[k][j] <= k < j;
          ahead_before[k][j] <= k < j;
        end
      end
      ack_next <= '0;
    end else if (cancel) begin
      ahead <= ahead_before;
    end else if (load) begin
      ahead_before <= ahead;
      for (int k = 0; k < NumKinds; k++) begin
        if (kind_pick[k]) begin
          for (int j = 0; j < NumKinds; j++) begin
            if (j != k) begin
              ahead[k][j] <= 1'b0;
              ahead[j][k] <= 1'b1;
            end
          end
        end
      end
      if (kind_pick[KindAck]) ack_next <= ack_conn + 1'b1;
    end
  end

  // the chosen frame waits here until the builder takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc_conn <= '0;
      desc_data <= 1'b0;
      desc_slot <= '0;
      desc_flags <= '0;
      desc_from_ctl <= 1'b0;
      desc_seq_from_max <= 1'b0;
      desc_seq <= '0;
    end else if (load) begin
      desc_valid <= 1'b1;
      desc_data <= kind_pick[KindData];
      desc_slot <= data_slot;
      desc_from_ctl <= kind_pick[KindCtl];
      desc_seq <= head_seq;
      if (kind_pick[KindData]) begin
        desc_conn <= slot_conn[data_slot];
        desc_flags <= FlagsData;
        desc_seq_from_max <= 1'b0;
      end else if (kind_pick[KindCtl]) begin
        desc_conn <= head_conn;
        desc_seq_from_max <= head_from_max;
        case (head_kind)
          CtlSyn: desc_flags <= FlagsSyn;
          CtlFin: desc_flags <= FlagsFin;
          CtlRst: desc_flags <= FlagsRst;
          CtlRstAck: desc_flags <= FlagsRstAck;
          default: desc_flags <= FlagsAck;
        endcase
      end else begin
        desc_conn <= ack_conn;
        desc_flags <= FlagsAck;
        desc_seq_from_max <= 1'b1;
      end
    end else if (take || cancel) begin
      desc_valid <= 1'b0;
    end
  end

endmodule
