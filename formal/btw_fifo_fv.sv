module btw_fifo_fv #(
    parameter  int Width      = 4,
    parameter  int Depth      = 3,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [Width-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  logic full;
  logic empty;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  btw_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // the run starts in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || !rst_n);

  // usage rules that the bound checker asserts on the pushing and popping units
  assume property (@(posedge clk) !rst_n || !(push && full) || pop);
  assume property (@(posedge clk) !rst_n || !pop || !empty);

  // handshakes as an ideal queue sees them
  logic popped;
  logic pushed;
  logic [CountWidth-1:0] held;

  assign popped = pop && !empty;
  assign pushed = push && (!full || popped);

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + CountWidth'(pushed) - CountWidth'(popped);
  end

  // One pushed word, chosen freely, is followed with the number of words
  // ahead of it. It must leave by the pop that finds none ahead.
  logic tracking;
  logic [Width-1:0] tracked;
  logic [CountWidth-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (popped && ahead == '0) tracking <= 1'b0;
      else if (popped) ahead <= ahead - 1'b1;
    end else if (pushed && pick) begin
      tracking <= 1'b1;
      tracked  <= push_data;
      ahead    <= held - CountWidth'(popped);
    end
  end

  // occupancy and flags
  assert property (@(posedge clk) !started || !rst_n || held <= CountWidth'(Depth));
  assert property (@(posedge clk) !started || !rst_n || count == held);
  assert property (@(posedge clk) !started || !rst_n || full == (held == CountWidth'(Depth)));
  assert property (@(posedge clk) !started || !rst_n || empty == (held == '0));

  // order, loss and duplication
  assert property (@(posedge clk) !started || !rst_n || !tracking || ahead < held);
  assert property (@(posedge clk) !started || !rst_n || !tracking || !popped || ahead != '0
      || pop_data == tracked);

  // reachability
  cover property (@(posedge clk) started && rst_n && tracking && popped && ahead == '0
      && held == CountWidth'(Depth));
  cover property (@(posedge clk) started && rst_n && push && full && pop);

endmodule
