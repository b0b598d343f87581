module btw_pos_events
  import btw_pkg::*;
#(
    parameter  int Inputs     = 2,
    parameter  int Depth      = 8,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic       [Inputs-1:0] push,
    input  btw_event_t              push_event[Inputs],
    output logic                    valid,
    output btw_event_t              event_data,
    output logic                    overflow
);

  localparam int PtrWidth = $clog2(Depth);
  localparam logic [CountWidth-1:0] Capacity = $unsigned(CountWidth'(Depth));

  // pointers wrap by overflow
  if (Depth != 2 ** PtrWidth) begin : g_bad_depth
    $error("btw_pos_events: depth %0d is not a power of two", Depth);
  end

  btw_event_t slots[Depth];
  logic [PtrWidth-1:0] head;
  logic [PtrWidth-1:0] tail;
  logic [CountWidth-1:0] count;
  logic popped;
  logic [CountWidth-1:0] room;
  logic [CountWidth-1:0] pushed;
  logic [PtrWidth-1:0] write_ptr[Inputs];
  logic [Inputs-1:0] accept;

  // the controller takes one event every cycle
  assign popped = count != '0;
  assign valid = popped;
  assign event_data = slots[head];
  assign room = Capacity - count + CountWidth'(popped);

  // inputs are packed in order behind the tail while room remains
  always_comb begin
    pushed = '0;
    for (int i = 0; i < Inputs; i++) begin
      write_ptr[i] = tail + PtrWidth'(pushed);
      accept[i] = push[i] && pushed < room;
      if (accept[i]) pushed = pushed + 1'b1;
    end
  end

  assign overflow = (push & ~accept) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (popped) head <= head + 1'b1;
      tail  <= tail + PtrWidth'(pushed);
      count <= count + pushed - CountWidth'(popped);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Inputs; i++) begin
      if (accept[i]) slots[write_ptr[i]] <= push_event[i];
    end
  end

endmodule
