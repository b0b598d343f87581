module btw_lot_events
  import btw_pkg::*;
#(
    parameter  int Inputs     = 3,
    parameter  int Depth      = 8,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [    Inputs-1:0] push,
    input  btw_event_t                  push_event[Inputs],
    output logic                        valid,
    output btw_event_t                  event_data,
    output logic       [CountWidth-1:0] count,
    output logic                        overflow
);

  // the pointers wrap by width, so Depth is a power of two
  localparam int PtrWidth = $clog2(Depth);

  btw_event_t slots[Depth];
  logic [PtrWidth-1:0] head;
  logic [PtrWidth-1:0] tail;
  logic [CountWidth-1:0] room;
  logic pop;

  // one event leaves per cycle, and the controller always takes it
  assign valid = count != '0;
  assign event_data = slots[head];
  assign pop = valid;

  assign room = CountWidth'(Depth) - count + CountWidth'(pop);
  // requests of one cycle take consecutive slots in input order
  logic [Inputs-1:0] store;
  logic [PtrWidth-1:0] store_slot[Inputs];
  logic [CountWidth-1:0] pushes;
  logic [CountWidth-1:0] accepted;

  always_comb begin
    pushes   = '0;
    accepted = '0;
    for (int i = 0; i < Inputs; i++) begin
      store[i] = push[i] && pushes < room;
      store_slot[i] = tail + PtrWidth'(pushes);
      pushes += CountWidth'(push[i]);
      accepted += CountWidth'(store[i]);
    end
  end

  assign overflow = pushes > room;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Inputs; i++) begin
      if (store[i]) slots[store_slot[i]] <= push_event[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      tail  <= tail + PtrWidth'(accepted);
      head  <= head + PtrWidth'(pop);
      count <= count + accepted - CountWidth'(pop);
    end
  end

endmodule
