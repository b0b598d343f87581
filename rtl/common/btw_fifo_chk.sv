module btw_fifo_chk #(
    parameter  int Width      = 32,
    parameter  int Depth      = 4,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     Width-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     Width-1:0] pop_data,
    input logic                  empty,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] Capacity = CountWidth'(Depth);

  logic pushed;
  logic popped;
  logic [CountWidth-1:0] next_count;

  assign popped = pop && !empty;
  assign pushed = push && (!full || popped);
  assign next_count = count + CountWidth'(pushed) - CountWidth'(popped);

  // usage
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("btw_fifo_chk: push into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("btw_fifo_chk: pop from an empty FIFO");

  // occupancy
  // the bound holds by width alone when Depth is one less than a power of two
  if (Depth < 2 ** CountWidth - 1) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) count <= Capacity)
    else $error("btw_fifo_chk: count %0d over depth %0d", count, Depth);
  end

  assert property (@(posedge clk) disable iff (!rst_n) full == (count == Capacity))
  else $error("btw_fifo_chk: full disagrees with count %0d", count);

  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("btw_fifo_chk: empty disagrees with count %0d", count);

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(next_count))
  else $error("btw_fifo_chk: count stepped wrongly to %0d", count);

  assert property (@(posedge clk) !rst_n |=> empty && count == '0)
  else $error("btw_fifo_chk: not empty after reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({full, empty, count}))
  else $error("btw_fifo_chk: unknown flags");

  // head of queue
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> $stable(pop_data))
  else $error("btw_fifo_chk: head changed without a pop");

  assert property (@(posedge clk) disable iff (!rst_n) empty && push |=> pop_data == $past(
      push_data
  ))
  else $error("btw_fifo_chk: word pushed into an empty FIFO is not at the head");

  // order, against a queue kept by the checker
  logic [Width-1:0] expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (popped) void'(expected.pop_front());
      if (pushed) expected.push_back(push_data);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) count == $unsigned(CountWidth'(expected.size())))
  else $error("btw_fifo_chk: count %0d, %0d words pushed and not popped", count, expected.size());

  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> pop_data == expected[0])
  else $error("btw_fifo_chk: head %h is not the oldest word %h", pop_data, expected[0]);

endmodule
