module btw_tcp_tx_slots_chk
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic                   msg_offer,
    input logic [SlotIdWidth-1:0] msg_offer_slot,
    input logic                   msg_claim,
    input logic [  ConnWidth-1:0] msg_claim_conn,
    input logic                   msg_done,
    input logic [SlotIdWidth-1:0] msg_done_slot,
    input logic                   msg_done_held,
    input logic                   msg_decide,
    input logic [SlotIdWidth-1:0] msg_decide_slot,
    input logic                   msg_decide_commit,
    input logic                   msg_drop,
    input logic [SlotIdWidth-1:0] msg_drop_slot,

    input logic                   resend_offer,
    input logic [SlotIdWidth-1:0] resend_offer_slot,
    input logic                   resend_claim,
    input logic [  ConnWidth-1:0] resend_claim_conn,
    input logic                   resend_done,
    input logic [SlotIdWidth-1:0] resend_done_slot,
    input logic                   resend_drop,
    input logic [SlotIdWidth-1:0] resend_drop_slot,

    input btw_tcp_state_e [ NumConns-1:0] state,
    input logic                           open_valid,
    input logic           [ConnWidth-1:0] open_conn,

    input logic                   pick,
    input logic [SlotIdWidth-1:0] pick_slot,
    input logic                   cancel,
    input logic [SlotIdWidth-1:0] cancel_slot,
    input logic                   release_valid,
    input logic [SlotIdWidth-1:0] release_slot,
    input logic                   held_drop,

    input logic [ NumSlots-1:0] slot_ready,
    input logic                 grant_valid,
    input logic [ConnWidth-1:0] grant_conn,
    input logic [ NumConns-1:0] msg_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Who holds each slot. A writer fills a slot from its claim to its done or
  // drop. A resend, or a message granted the fast path, then waits for the
  // frame path, which holds it from its pick to its release or cancel. A
  // waiting slot whose connection is closed or opened again, or whose held
  // message is aborted, is freed unsent.
  logic [NumSlots-1:0] filling;
  logic [NumSlots-1:0] by_resend;
  logic [NumSlots-1:0] waiting;
  logic [NumSlots-1:0] on_wire;
  logic [NumSlots-1:0] reopened;
  logic [NumSlots-1:0] held_waiting;
  logic [NumSlots-1:0][ConnWidth-1:0] owner_conn;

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
    assign claim_msg[s] = msg_claim && msg_offer && msg_offer_slot == s;
    assign claim_resend[s] = resend_claim && resend_offer && resend_offer_slot == s;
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
      owner_conn <= '0;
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

  // The frame path drops the held message only when its stretch runs out,
  // which is after its slot has been read out and released.
  logic undecided;
  logic [SlotIdWidth-1:0] undecided_slot;
  logic undecided_granted;
  logic stretching;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided <= 1'b0;
      undecided_slot <= '0;
      undecided_granted <= 1'b0;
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

  a_held_drop_stretching :
  assert property (held_drop |-> stretching);

  // offers: none before run, only of a free slot, never the one just claimed
  logic [NumSlots-1:0] claimed_last;

  always_ff @(posedge clk) claimed_last <= rst_n ? claim_msg | claim_resend : '0;

  a_offer_after_run :
  assert property (!run |-> !msg_offer && !resend_offer);

  a_offer_free :
  assert property ((!msg_offer || free[msg_offer_slot]) && (!resend_offer || free[resend_offer_slot]));

  a_offer_not_claimed_last :
  assert property ((!msg_offer || !claimed_last[msg_offer_slot])
      && (!resend_offer || !claimed_last[resend_offer_slot]));

  // the writers end only the slot they fill
  a_end_own_slot :
  assert property ((!msg_done || filling[msg_done_slot] && !by_resend[msg_done_slot])
      && (!resend_done || filling[resend_done_slot] && by_resend[resend_done_slot]));

  // a grant is the fast path of the message just done
  a_grant_at_done :
  assert property (grant_valid |-> msg_done && grant_conn == owner_conn[msg_done_slot]);

  // the frame path sees exactly the slots that wait for it
  a_ready_waiting :
  assert property (slot_ready == waiting);

  a_pick_waiting :
  assert property (pick |-> waiting[pick_slot]);

  a_release_own :
  assert property ((!release_valid || on_wire[release_slot]) && (!cancel || on_wire[cancel_slot]));

  // A freed slot is offered again at once to a writer that can take it, and
  // to the send buffer first, so a waiting resend is served by the next slot
  // freed.
  logic [NumSlots-1:0] free_last;
  logic fresh;

  always_ff @(posedge clk) free_last <= rst_n ? free : '1;

  assign fresh = (free & ~free_last) != '0;

  a_free_offered :
  assert property (run && free != '0 && !(msg_filling && resend_filling) |->
      msg_offer && !msg_filling || resend_offer && !resend_filling);

  a_freed_to_resend :
  assert property (run && fresh && !resend_filling |-> resend_offer);

  // a message is pending from its claim until its done or drop
  logic [NumConns-1:0] pending;

  always_comb begin
    pending = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (filling[s] && !by_resend[s]) pending[owner_conn[s]] = 1'b1;
    end
  end

  a_msg_pending :
  assert property (msg_pending == pending);

endmodule
