module btw_tcp_tx_slots
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    btw_tcp_slot_if.tx slot_msg,
    btw_tcp_slot_if.tx slot_resend,

    input logic           [ NumConns-1:0]                  takes,
    input logic           [ NumConns-1:0][   SeqWidth-1:0] una,
    input logic           [ NumConns-1:0][WindowWidth-1:0] snd_wnd,
    input btw_tcp_state_e [ NumConns-1:0]                  state,
    input logic                                            open_valid,
    input logic           [ConnWidth-1:0]                  open_conn,
    input logic           [ NumConns-1:0][   SeqWidth-1:0] sch,

    output logic               [NumSlots-1:0]                  slot_ready,
    output logic               [NumSlots-1:0]                  slot_void,
    output logic               [NumSlots-1:0]                  slot_waiting,
    output logic               [NumSlots-1:0]                  slot_newer,
    output logic               [NumSlots-1:0]                  slot_held,
    output btw_tcp_slot_kind_e [NumSlots-1:0]                  slot_kind,
    output logic               [NumSlots-1:0][  ConnWidth-1:0] slot_conn,
    output logic               [NumSlots-1:0][   SeqWidth-1:0] slot_seq,
    output logic               [NumSlots-1:0][MsgLenWidth-1:0] slot_length,
    output logic               [NumSlots-1:0][   SumWidth-1:0] slot_sum,

    input logic                   pick,
    input logic [SlotIdWidth-1:0] pick_slot,
    input logic                   cancel,
    input logic [SlotIdWidth-1:0] cancel_slot,
    input logic                   release_valid,
    input logic [SlotIdWidth-1:0] release_slot,

    input  logic [      NumSlots-1:0]                rd_en,
    input  logic [SlotIndexWidth-1:0]                rd_index,
    output logic [      NumSlots-1:0][DataWidth-1:0] rd_data,

    output logic commit_now,
    output logic abort_now,
    input  logic held_drop,

    output logic                 grant_valid,
    output logic [ConnWidth-1:0] grant_conn,
    output logic [ SeqWidth-1:0] grant_sch,
    output logic                 claim_valid,
    output logic [ConnWidth-1:0] claim_conn,
    output logic [ SeqWidth-1:0] claim_sch,
    output logic                 abort_valid,
    output logic [ConnWidth-1:0] abort_conn,
    output logic [ SeqWidth-1:0] abort_sch,
    output logic                 drop_valid,
    output logic [ConnWidth-1:0] drop_conn,
    output logic [ SeqWidth-1:0] drop_sch,

    output logic [NumConns-1:0] msg_pending
);

  typedef enum logic [1:0] {
    StageFree,
    StageFill,
    StageReady,
    StagePicked
  } stage_e;

  stage_e [NumSlots-1:0] stage;
  logic [NumSlots-1:0] by_resend;
  logic [NumSlots-1:0] stale;
  logic [NumSlots-1:0] was_free;
  logic [NumSlots-1:0][SeqWidth-1:0] room;

  logic [NumSlots-1:0] free;
  logic [NumSlots-1:0] fresh;
  logic [NumSlots-1:0] msg_filling;
  logic msg_busy;
  logic resend_busy;

  logic [NumSlots-1:0] msg_claim;
  logic [NumSlots-1:0] resend_claim;
  logic [NumSlots-1:0] done_hit;
  logic [NumSlots-1:0] drop_hit;
  logic [NumSlots-1:0] grant;
  logic [NumSlots-1:0] room_ok;
  logic [NumSlots-1:0] freed;
  logic decide_same;

  logic held_valid;
  logic [SlotIdWidth-1:0] held_slot;
  logic [ConnWidth-1:0] held_conn;
  logic [SeqWidth-1:0] held_seq;
  logic decide_hit;
  logic held_lost;

  // offers
  for (genvar s = 0; s < NumSlots; s++) begin : g_free
    assign free[s] = stage[s] == StageFree;
    assign fresh[s] = free[s] && !was_free[s];
    assign msg_filling[s] = stage[s] == StageFill && !by_resend[s];
  end

  always_comb begin
    msg_busy = 1'b0;
    resend_busy = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stage[s] == StageFill && !by_resend[s]) msg_busy = 1'b1;
      if (stage[s] == StageFill && by_resend[s]) resend_busy = 1'b1;
    end
  end

  // A slot that has just come free goes to the send buffer for its first
  // cycle, because that writer cannot say it is waiting and would otherwise
  // lose every slot to full-rate messages.
  always_comb begin
    slot_msg.offer = 1'b0;
    slot_msg.offer_slot = '0;
    slot_resend.offer = 1'b0;
    slot_resend.offer_slot = '0;
    if (run) begin
      if (free[0] && free[1]) begin
        slot_msg.offer = 1'b1;
        slot_msg.offer_slot = 1'b0;
        slot_resend.offer = 1'b1;
        slot_resend.offer_slot = 1'b1;
      end else if (free[0] || free[1]) begin
        if (msg_busy || (!resend_busy && (fresh[0] || fresh[1]))) begin
          slot_resend.offer = !resend_busy;
          slot_resend.offer_slot = free[1];
        end else begin
          slot_msg.offer = !msg_busy;
          slot_msg.offer_slot = free[1];
        end
      end
    end
  end

  // writer events per slot
  // a decision in the cycle of its own message's done
  assign decide_same = slot_msg.decide && !decide_hit && slot_msg.done && slot_msg.done_held &&
      slot_msg.decide_slot == slot_msg.done_slot;

  for (genvar s = 0; s < NumSlots; s++) begin : g_events
    assign msg_claim[s] = slot_msg.claim && slot_msg.offer && slot_msg.offer_slot == s;
    assign resend_claim[s] = slot_resend.claim && slot_resend.offer && slot_resend.offer_slot == s;
    assign done_hit[s] = stage[s] == StageFill &&
        (by_resend[s] ? slot_resend.done && slot_resend.done_slot == s :
                        slot_msg.done && slot_msg.done_slot == s);
    assign drop_hit[s] = stage[s] == StageFill &&
        (by_resend[s] ? slot_resend.drop && slot_resend.drop_slot == s :
                        slot_msg.drop && slot_msg.drop_slot == s);

    // window room is one cycle old, taken from the claim inputs in the claim cycle
    assign room_ok[s] = !room[s][SeqWidth-1] && room[s] >= SeqWidth'(slot_msg.done_length);
    assign grant[s] = done_hit[s] && !by_resend[s] && !stale[s] && takes[slot_conn[s]] &&
        sch[slot_conn[s]] == slot_seq[s] && room_ok[s];

    assign slot_void[s] = stale[s] || state[slot_conn[s]] == StClosed ||
        (slot_held[s] && abort_now);
    assign slot_ready[s] = stage[s] == StageReady;
    assign slot_waiting[s] = stage[s] == StageFill || stage[s] == StageReady;

    assign freed[s] = (stage[s] == StageReady && slot_void[s]) ||
        (stage[s] == StagePicked && cancel && cancel_slot == s);
  end

  // Frames of a connection leave in the order their bytes were handed over.
  // A resend is handed over at its claim and a message at its grant, so a
  // message still filling is newer than a resend claimed meanwhile, although
  // it was claimed first. SCH has already passed the resend's bytes when the
  // message is granted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= {NumSlots{StageFree}};
      by_resend <= '0;
      stale <= '0;
      was_free <= '1;
      slot_newer <= '0;
      slot_held <= '0;
      slot_kind <= {NumSlots{SlotMessage}};
      slot_conn <= '0;
      slot_seq <= '0;
      slot_length <= '0;
      slot_sum <= '0;
    end else begin
      was_free <= free;
      for (int s = 0; s < NumSlots; s++) begin
        if (msg_claim[s] || resend_claim[s]) begin
          stage[s] <= StageFill;
          by_resend[s] <= resend_claim[s];
          stale[s] <= 1'b0;
          slot_held[s] <= 1'b0;
          slot_kind[s] <= resend_claim[s] ? slot_resend.claim_kind : slot_msg.claim_kind;
          slot_conn[s] <= resend_claim[s] ? slot_resend.claim_conn : slot_msg.claim_conn;
          slot_seq[s] <= resend_claim[s] ? slot_resend.claim_seq : slot_msg.claim_seq;
          slot_length[s] <= resend_claim[s] ? slot_resend.claim_length : slot_msg.claim_length;
          slot_newer[s] <= msg_claim[s] ? !free[1-s] || resend_claim[1-s] :
              !free[1-s] && !msg_filling[1-s];
        end else if (done_hit[s]) begin
          if (by_resend[s] || (grant[s] && !decide_same)) stage[s] <= StageReady;
          else stage[s] <= StageFree;
          slot_length[s] <= by_resend[s] ? slot_resend.done_length : slot_msg.done_length;
          slot_sum[s] <= by_resend[s] ? slot_resend.done_sum : slot_msg.done_sum;
          slot_held[s] <= !by_resend[s] && slot_msg.done_held && !decide_same;
        end else if (drop_hit[s]) begin
          stage[s] <= StageFree;
        end else if (stage[s] == StageReady && pick && pick_slot == SlotIdWidth'(s)) begin
          stage[s] <= StagePicked;
        end else if (freed[s] || (stage[s] == StagePicked && release_valid && release_slot == SlotIdWidth'(s))) begin
          stage[s] <= StageFree;
          slot_held[s] <= 1'b0;
        end

        if (!(msg_claim[s] || resend_claim[s]) && (msg_claim[1-s] || resend_claim[1-s])) begin
          slot_newer[s] <= resend_claim[1-s] && msg_filling[s];
        end
        if (decide_hit && !done_hit[s]) slot_held[s] <= 1'b0;
        if (open_valid && open_conn == slot_conn[s] && !free[s]) stale[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (msg_claim[s] || resend_claim[s]) begin
        room[s] <= resend_claim[s] ?
            una[slot_resend.claim_conn] + SeqWidth'(snd_wnd[slot_resend.claim_conn]) - slot_resend.claim_seq :
            una[slot_msg.claim_conn] + SeqWidth'(snd_wnd[slot_msg.claim_conn]) - slot_msg.claim_seq;
      end else begin
        room[s] <= una[slot_conn[s]] + SeqWidth'(snd_wnd[slot_conn[s]]) - slot_seq[s];
      end
    end
  end

  // the held message: at most one exists
  assign decide_hit = slot_msg.decide && held_valid && slot_msg.decide_slot == held_slot;
  assign commit_now = decide_hit && slot_msg.decide_commit;
  assign abort_now  = decide_hit && !slot_msg.decide_commit;

  // a held message whose slot is given up unsent no longer takes decisions
  always_comb begin
    held_lost = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_held[s] && freed[s] && !abort_now) held_lost = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_slot  <= '0;
      held_conn  <= '0;
      held_seq   <= '0;
    end else begin
      if (decide_hit || held_drop || held_lost) held_valid <= 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (grant[s] && slot_msg.done_held && !decide_same) begin
          held_valid <= 1'b1;
          held_slot  <= SlotIdWidth'(s);
          held_conn  <= slot_conn[s];
          held_seq   <= slot_seq[s];
        end
      end
    end
  end

  // send pointer moves
  always_comb begin
    grant_valid = 1'b0;
    grant_conn = '0;
    grant_sch = '0;
    drop_valid = 1'b0;
    drop_conn = '0;
    drop_sch = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (grant[s] && !decide_same) begin
        grant_valid = 1'b1;
        grant_conn  = slot_conn[s];
        grant_sch   = slot_seq[s] + SeqWidth'(slot_msg.done_length);
      end
      if (drop_hit[s] && by_resend[s] && !stale[s] &&
          (slot_kind[s] == SlotNew || slot_kind[s] == SlotProbe)) begin
        drop_valid = 1'b1;
        drop_conn  = slot_conn[s];
        drop_sch   = slot_seq[s];
      end
    end
  end

  assign claim_valid = slot_resend.claim && slot_resend.offer &&
      (slot_resend.claim_kind == SlotNew || slot_resend.claim_kind == SlotProbe);
  assign claim_conn = slot_resend.claim_conn;
  assign claim_sch = slot_resend.claim_seq + SeqWidth'(slot_resend.claim_length);

  assign abort_valid = abort_now;
  assign abort_conn = held_conn;
  assign abort_sch = held_seq;

  always_comb begin
    msg_pending = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stage[s] == StageFill && !by_resend[s]) msg_pending[slot_conn[s]] = 1'b1;
    end
  end

  // payload storage, one array per slot so both writers can write in one cycle
  for (genvar s = 0; s < NumSlots; s++) begin : g_ram
    logic msg_write;
    logic resend_write;

    assign msg_write = slot_msg.wr_valid && slot_msg.wr_slot == s;
    assign resend_write = slot_resend.wr_valid && slot_resend.wr_slot == s;

    btw_ram_1r1w #(
        .Depth(SlotBeats),
        .Width(DataWidth)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en[s]),
        .rd_addr(rd_index),
        .rd_data(rd_data[s]),
        .wr_en  (msg_write || resend_write),
        .wr_addr(msg_write ? slot_msg.wr_index : slot_resend.wr_index),
        .wr_data(msg_write ? slot_msg.wr_data : slot_resend.wr_data)
    );
  end

endmodule
