module btw_win_evq
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic         [1:0] push,
    input  btw_win_evt_t [1:0] events,
    output logic               room_for_lost,
    output logic               evt_valid,
    output btw_event_t         evt_data
);

  localparam int PtrWidth = $clog2(EventQueueDepth);

  logic               [                     1:0] stage_valid;
  btw_win_evt_t       [                     1:0] stage;
  btw_win_evt_entry_t [                     1:0] formed;
  btw_win_evt_entry_t                            slots       [EventQueueDepth];
  logic               [            PtrWidth-1:0] head_ptr;
  logic               [            PtrWidth-1:0] tail_ptr;
  logic               [EventQueueCountWidth-1:0] count;
  logic                                          pop;
  btw_win_evt_entry_t                            head;

  // numbers are put together one cycle after the decision. A slot below the
  // commit point's own slot belongs to the next turn of the bitmap.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [IdxWidth-1:0] low;
      logic                wrapped;
      low = stage[e].found ? stage[e].index : stage[e].base[IdxWidth-1:0];
      wrapped = !stage[e].found || stage[e].index < stage[e].base[IdxWidth-1:0];
      formed[e].kind = stage[e].kind;
      formed[e].slot = stage[e].slot;
      formed[e].number = stage[e].base;
      if (stage[e].in_bitmap) begin
        formed[e].number[IdxWidth-1:0] = low;
        formed[e].number[SeqWidth-1:IdxWidth] = stage[e].base[SeqWidth-1:IdxWidth] + 1'(wrapped);
      end
      formed[e].count = stage[e].count;
    end
  end

  // a loss declaration adds two events, and up to four more from the ops
  // ahead of it may still be on their way
  assign room_for_lost = count <= EventQueueCountWidth'(EventQueueDepth - EventRoomForLost);

  assign pop = count != '0;
  assign head = slots[head_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      head_ptr    <= '0;
      tail_ptr    <= '0;
      count       <= '0;
      evt_valid   <= 1'b0;
    end else begin
      stage_valid <= push;
      tail_ptr <= tail_ptr + PtrWidth'(stage_valid[0]) + PtrWidth'(stage_valid[1]);
      head_ptr <= head_ptr + PtrWidth'(pop);
      count <= count + EventQueueCountWidth'(stage_valid[0]) +
          EventQueueCountWidth'(stage_valid[1]) - EventQueueCountWidth'(pop);
      evt_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    stage <= events;
    if (stage_valid[0]) slots[tail_ptr] <= formed[0];
    if (stage_valid[1]) slots[tail_ptr+PtrWidth'(stage_valid[0])] <= formed[1];
    evt_data.w0 <= {head.kind, 5'd0, head.slot, 16'd0};
    evt_data.w1 <= head.number[31:0];
    evt_data.w2 <= head.number[SeqWidth-1:32];
    evt_data.w3 <= head.kind == EVT_LOST ? 32'(head.count) : 32'd0;
  end

endmodule
