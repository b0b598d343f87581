module btw_fifo_depth_tb #(
    parameter int Width  = 32,
    parameter int Depth  = 4,
    parameter int Cycles = 20000
) (
    input  logic clk,
    output bit   done,
    output int   passed,
    output int   failed
);

  localparam int CountWidth = $clog2(Depth + 1);

  logic rst_n;
  logic push;
  logic [Width-1:0] push_data;
  logic full;
  logic pop;
  logic [Width-1:0] pop_data;
  logic empty;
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

  logic [Width-1:0] model[$];
  int full_cycles;
  int both_when_full;
  int empty_cycles;

  function automatic void tally(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("MISMATCH fifo depth %0d: %s", Depth, what);
    end
  endfunction

  // one cycle: check the outputs against the queue, then drive a legal request
  task automatic cycle(input int push_percent, input int pop_percent, input bit illegal);
    @(negedge clk);
    tally(
        count === CountWidth'(model.size()) && empty === (model.size() == 0) &&
              full === (model.size() == Depth),
        $sformatf("count %0d empty %b full %b, queue holds %0d", count, empty, full, model.size()));
    if (model.size() != 0) begin
      tally(pop_data === model[0], $sformatf("head %h, expected %h", pop_data, model[0]));
    end

    pop = model.size() != 0 && $urandom_range(99) < pop_percent;
    push = (model.size() < Depth || pop) && $urandom_range(99) < push_percent;
    push_data = Width'($urandom());
    if (illegal) begin
      push = 1'b1;
      pop  = 1'b0;
    end

    if (model.size() == Depth) full_cycles++;
    if (model.size() == 0) empty_cycles++;
    if (model.size() == Depth && push && pop) both_when_full++;
    if (pop) void'(model.pop_front());
    if (push && model.size() < Depth) model.push_back(push_data);
  endtask

  task automatic reset();
    @(negedge clk);
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    model.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    reset();

    // fill, drain, then mixed rates, with a reset under traffic between rounds
    repeat (4) begin
      for (int n = 0; n < Cycles / 8; n++) cycle(80, 20, 1'b0);
      for (int n = 0; n < Cycles / 8; n++) cycle(20, 80, 1'b0);
      for (int n = 0; n < Cycles / 8; n++) cycle(60, 60, 1'b0);
      reset();
    end

    // a push into a full FIFO on request, to see the checker fire
    if ($test$plusargs("illegal_push")) begin
      while (model.size() < Depth) cycle(100, 0, 1'b0);
      cycle(0, 0, 1'b1);
      cycle(0, 0, 1'b0);
    end

    tally(full_cycles > 0 && empty_cycles > 0 && both_when_full > 0, $sformatf(
          "full %0d, empty %0d, push and pop when full %0d cycles",
          full_cycles,
          empty_cycles,
          both_when_full
          ));
    done = 1'b1;
  end

endmodule
