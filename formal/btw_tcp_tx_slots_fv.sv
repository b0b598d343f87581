module btw_tcp_tx_slots_fv
  import btw_tcp_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  msg_claim,
    input btw_tcp_slot_kind_e                                    msg_claim_kind,
    input logic               [  ConnWidth-1:0]                  msg_claim_conn,
    input logic               [   SeqWidth-1:0]                  msg_claim_seq,
    input logic                                                  msg_done,
    input logic               [SlotIdWidth-1:0]                  msg_done_slot,
    input logic               [MsgLenWidth-1:0]                  msg_done_length,
    input logic                                                  msg_done_held,
    input logic                                                  msg_decide,
    input logic               [SlotIdWidth-1:0]                  msg_decide_slot,
    input logic                                                  msg_decide_commit,
    input logic                                                  msg_drop,
    input logic               [SlotIdWidth-1:0]                  msg_drop_slot,
    input logic                                                  resend_claim,
    input btw_tcp_slot_kind_e                                    resend_claim_kind,
    input logic               [  ConnWidth-1:0]                  resend_claim_conn,
    input logic               [   SeqWidth-1:0]                  resend_claim_seq,
    input logic               [MsgLenWidth-1:0]                  resend_claim_length,
    input logic                                                  resend_done,
    input logic               [SlotIdWidth-1:0]                  resend_done_slot,
    input logic               [MsgLenWidth-1:0]                  resend_done_length,
    input logic                                                  resend_drop,
    input logic               [SlotIdWidth-1:0]                  resend_drop_slot,
    input logic               [   NumConns-1:0]                  takes,
    input logic               [   NumConns-1:0][   SeqWidth-1:0] una,
    input logic               [   NumConns-1:0][WindowWidth-1:0] snd_wnd,
    input btw_tcp_state_e     [   NumConns-1:0]                  state,
    input logic                                                  open_valid,
    input logic               [  ConnWidth-1:0]                  open_conn,
    input logic               [   NumConns-1:0][   SeqWidth-1:0] sch,
    input logic                                                  pick,
    input logic               [SlotIdWidth-1:0]                  pick_slot,
    input logic                                                  cancel,
    input logic               [SlotIdWidth-1:0]                  cancel_slot,
    input logic                                                  release_valid,
    input logic               [SlotIdWidth-1:0]                  release_slot,
    input logic                                                  held_drop
);

  btw_tcp_slot_if slot_msg ();
  btw_tcp_slot_if slot_resend ();

  // payload beats and sums play no part in ownership
  assign slot_msg.claim = msg_claim;
  assign slot_msg.claim_kind = msg_claim_kind;
  assign slot_msg.claim_conn = msg_claim_conn;
  assign slot_msg.claim_seq = msg_claim_seq;
  assign slot_msg.claim_length = '0;
  assign slot_msg.wr_valid = 1'b0;
  assign slot_msg.wr_slot = '0;
  assign slot_msg.wr_index = '0;
  assign slot_msg.wr_data = '0;
  assign slot_msg.done = msg_done;
  assign slot_msg.done_slot = msg_done_slot;
  assign slot_msg.done_length = msg_done_length;
  assign slot_msg.done_sum = '0;
  assign slot_msg.done_held = msg_done_held;
  assign slot_msg.decide = msg_decide;
  assign slot_msg.decide_slot = msg_decide_slot;
  assign slot_msg.decide_commit = msg_decide_commit;
  assign slot_msg.drop = msg_drop;
  assign slot_msg.drop_slot = msg_drop_slot;

  assign slot_resend.claim = resend_claim;
  assign slot_resend.claim_kind = resend_claim_kind;
  assign slot_resend.claim_conn = resend_claim_conn;
  assign slot_resend.claim_seq = resend_claim_seq;
  assign slot_resend.claim_length = resend_claim_length;
  assign slot_resend.wr_valid = 1'b0;
  assign slot_resend.wr_slot = '0;
  assign slot_resend.wr_index = '0;
  assign slot_resend.wr_data = '0;
  assign slot_resend.done = resend_done;
  assign slot_resend.done_slot = resend_done_slot;
  assign slot_resend.done_length = resend_done_length;
  assign slot_resend.done_sum = '0;
  assign slot_resend.done_held = 1'b0;
  assign slot_resend.decide = 1'b0;
  assign slot_resend.decide_slot = '0;
  assign slot_resend.decide_commit = 1'b0;
  assign slot_resend.drop = resend_drop;
  assign slot_resend.drop_slot = resend_drop_slot;

  // nothing moves in reset or in the first cycle after it
  logic run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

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
  logic [NumSlots-1:0][DataWidth-1:0] rd_data;
  logic commit_now;
  logic abort_now;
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
  logic [NumConns-1:0] msg_pending;

  btw_tcp_tx_slots dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .slot_msg     (slot_msg),
      .slot_resend  (slot_resend),
      .takes        (takes),
      .una          (una),
      .snd_wnd      (snd_wnd),
      .state        (state),
      .open_valid   (open_valid),
      .open_conn    (open_conn),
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
      .rd_en        ('0),
      .rd_index     ('0),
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
      .msg_pending  (msg_pending)
  );

  // the run starts in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || !rst_n);

  // Who holds each slot, from the writers' and the frame path's events.
  // A writer fills a slot from its claim to its done or drop. A resend, or a
  // message granted the fast path, then waits for the frame path, which holds
  // it from its pick to its release or cancel. A waiting slot whose
  // connection is closed or opened again, or whose held message is aborted,
  // is freed unsent.
  logic [NumSlots-1:0] filling;
  logic [NumSlots-1:0] by_resend;
  logic [NumSlots-1:0] waiting;
  logic [NumSlots-1:0] on_wire;
  logic [NumSlots-1:0] reopened;
  logic [NumSlots-1:0] held_waiting;
  logic [NumSlots-1:0][ConnWidth-1:0] owner_conn;
  logic undecided;
  logic [SlotIdWidth-1:0] undecided_slot;

  logic [NumSlots-1:0] claim_msg;
  logic [NumSlots-1:0] claim_resend;
  logic [NumSlots-1:0] done_msg;
  logic [NumSlots-1:0] done_resend;
  logic [NumSlots-1:0] dropped;
  logic [NumSlots-1:0] picked;
  logic [NumSlots-1:0] released;
  logic [NumSlots-1:0] aborted;
  logic [NumSlots-1:0] voided;
  logic [NumSlots-1:0] free;
  logic msg_filling;
  logic resend_filling;

  for (genvar s = 0; s < NumSlots; s++) begin : g_event
    assign claim_msg[s] = msg_claim && slot_msg.offer_slot == s;
    assign claim_resend[s] = resend_claim && slot_resend.offer_slot == s;
    assign done_msg[s] = msg_done && msg_done_slot == s;
    assign done_resend[s] = resend_done && resend_done_slot == s;
    assign dropped[s] = msg_drop && msg_drop_slot == s || resend_drop && resend_drop_slot == s;
    assign picked[s] = pick && pick_slot == s;
    assign released[s] = release_valid && release_slot == s;
    assign aborted[s] = msg_decide && !msg_decide_commit && msg_decide_slot == s && held_waiting[s];
    assign voided[s] = waiting[s] && (state[owner_conn[s]] == StClosed || reopened[s] || aborted[s]);
    assign free[s] = !filling[s] && !waiting[s] && !on_wire[s];
  end

  always_comb begin
    msg_filling = 1'b0;
    resend_filling = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (filling[s] && !by_resend[s]) msg_filling = 1'b1;
      if (filling[s] && by_resend[s]) resend_filling = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= '0;
      by_resend <= '0;
      waiting <= '0;
      on_wire <= '0;
      reopened <= '0;
      held_waiting <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (claim_msg[s] || claim_resend[s]) begin
          filling[s] <= 1'b1;
          by_resend[s] <= claim_resend[s];
          owner_conn[s] <= claim_resend[s] ? resend_claim_conn : msg_claim_conn;
          reopened[s] <= 1'b0;
        end else begin
          if (done_msg[s] || done_resend[s] || dropped[s]) filling[s] <= 1'b0;
          if (!free[s] && open_valid && open_conn == owner_conn[s]) reopened[s] <= 1'b1;
        end

        if (done_resend[s] || done_msg[s] && grant_valid) waiting[s] <= 1'b1;
        else if (picked[s] || voided[s]) waiting[s] <= 1'b0;

        if (picked[s]) on_wire[s] <= 1'b1;
        else if (released[s] || cancel && cancel_slot == SlotIdWidth'(s)) on_wire[s] <= 1'b0;

        if (done_msg[s] && grant_valid && msg_done_held && !msg_decide) held_waiting[s] <= 1'b1;
        else if (msg_decide || held_drop || picked[s] || voided[s]) held_waiting[s] <= 1'b0;
      end
    end
  end

  // At most one message is undecided. Its frame can stretch once its slot
  // has been read out and released.
  logic undecided_granted;
  logic stretching;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided  <= 1'b0;
      stretching <= 1'b0;
    end else if (msg_done && msg_done_held && !msg_decide) begin
      undecided <= 1'b1;
      undecided_slot <= msg_done_slot;
      undecided_granted <= grant_valid;
      stretching <= 1'b0;
    end else if (msg_decide || held_drop) begin
      undecided  <= !msg_decide;
      stretching <= 1'b0;
    end else if (undecided && undecided_granted && released[undecided_slot]) begin
      stretching <= 1'b1;
    end
  end

  // the writers claim only what is offered and end only what they fill
  assume property (@(posedge clk) !msg_claim || slot_msg.offer);
  assume property (@(posedge clk) !resend_claim || slot_resend.offer);
  assume property (@(posedge clk) !msg_done || filling[msg_done_slot] && !by_resend[msg_done_slot]);
  assume property (@(posedge clk) !msg_drop || filling[msg_drop_slot] && !by_resend[msg_drop_slot]);
  assume property (@(posedge clk) !resend_done || filling[resend_done_slot]
      && by_resend[resend_done_slot]);
  assume property (@(posedge clk) !resend_drop || filling[resend_drop_slot]
      && by_resend[resend_drop_slot]);
  assume property (@(posedge clk) !(msg_done && msg_drop) && !(resend_done && resend_drop));
  assume property (@(posedge clk) !msg_claim || !msg_filling || msg_done || msg_drop);
  assume property (@(posedge clk) !resend_claim || !resend_filling || resend_done || resend_drop);

  // a decision only for the undecided message, also in the cycle of its done
  assume property (@(posedge clk) !msg_done || !msg_done_held || !undecided);
  assume property (@(posedge clk) !msg_decide || undecided && msg_decide_slot == undecided_slot
      || msg_done && msg_done_held && msg_decide_slot == msg_done_slot);

  // the frame path picks a ready slot, gives back only what it holds, and
  // drops the held message only when its stretch runs out
  assume property (@(posedge clk) !pick || slot_ready[pick_slot] && !slot_void[pick_slot]);
  assume property (@(posedge clk) !release_valid || on_wire[release_slot]);
  assume property (@(posedge clk) !cancel || on_wire[cancel_slot]);
  assume property (@(posedge clk) !held_drop || stretching);

  // offers: none before run, one writer each, never the one just claimed,
  // only a free one
  logic [NumSlots-1:0] claimed_last;

  always_ff @(posedge clk) claimed_last <= rst_n ? claim_msg | claim_resend : '0;

  assert property (@(posedge clk) !rst_n || run || !slot_msg.offer && !slot_resend.offer);
  assert property (@(posedge clk) !rst_n || !slot_msg.offer || !slot_resend.offer
      || slot_msg.offer_slot != slot_resend.offer_slot);
  assert property (@(posedge clk) !rst_n || !slot_msg.offer || !claimed_last[slot_msg.offer_slot]);
  assert property (@(posedge clk) !rst_n || !slot_resend.offer
      || !claimed_last[slot_resend.offer_slot]);
  assert property (@(posedge clk) !rst_n || !slot_msg.offer || free[slot_msg.offer_slot]);
  assert property (@(posedge clk) !rst_n || !slot_resend.offer || free[slot_resend.offer_slot]);

  // a grant is the fast path of the message just done
  assert property (@(posedge clk) !rst_n || !grant_valid || msg_done
      && grant_conn == owner_conn[msg_done_slot]);

  // the frame path sees exactly the slots that wait for it
  assert property (@(posedge clk) !rst_n || slot_ready == waiting);

  // A freed slot is offered again at once to a writer that can take it, and
  // to the send buffer first, so a waiting resend is served by the next slot
  // freed.
  logic [NumSlots-1:0] free_last;
  logic fresh;

  always_ff @(posedge clk) free_last <= rst_n ? free : '1;

  assign fresh = (free & ~free_last) != '0;

  assert property (@(posedge clk) !rst_n || !run || free == '0 || msg_filling && resend_filling
      || slot_msg.offer && !msg_filling || slot_resend.offer && !resend_filling);
  assert property (@(posedge clk) !rst_n || !run || !fresh || resend_filling || slot_resend.offer);

  // a message is pending from its claim until its done or drop
  logic [NumConns-1:0] pending;

  always_comb begin
    pending = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (filling[s] && !by_resend[s]) pending[owner_conn[s]] = 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || msg_pending == pending);

  // reachability
  logic [NumSlots-1:0] sent;

  always_ff @(posedge clk) begin
    if (!rst_n) sent <= '0;
    else sent <= sent | released;
  end

  cover property (@(posedge clk) rst_n && sent[0] && claim_resend[0]);
  cover property (@(posedge clk) rst_n && run && fresh && msg_filling && slot_resend.offer);
  cover property (@(posedge clk) rst_n && aborted[1] && !on_wire[1]);

endmodule
