module btw_fifo #(
    parameter  int Width      = 32,
    parameter  int Depth      = 4,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam int PtrWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Depth - 1);

  logic [Width-1:0] slots[Depth];
  logic [PtrWidth-1:0] head;
  logic [PtrWidth-1:0] tail;
  logic do_push;
  logic do_pop;

  // a pop in the same cycle frees the slot a push into a full queue needs
  assign do_pop = pop && !empty;
  assign do_push = push && (!full || do_pop);

  assign full = count == CountWidth'(Depth);
  assign empty = count == '0;

  // one-hot read, so that a depth other than a power of two has no read past the end
  always_comb begin
    pop_data = '0;
    for (int i = 0; i < Depth; i++) begin
      if (head == PtrWidth'(i)) pop_data |= slots[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (do_push) tail <= tail == LastSlot ? '0 : tail + 1'b1;
      if (do_pop) head <= head == LastSlot ? '0 : head + 1'b1;
      if (do_push != do_pop) count <= do_push ? count + 1'b1 : count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) slots[tail] <= push_data;
  end

endmodule
