module btw_fifo_tb;

  localparam int NumDepths = 5;

  logic clk;
  bit [NumDepths-1:0] done;
  int passed[NumDepths];
  int failed[NumDepths];
  int total_passed;
  int total_failed;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  btw_fifo_depth_tb #(
      .Width(32),
      .Depth(1)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  btw_fifo_depth_tb #(
      .Width(8),
      .Depth(2)
  ) u_depth2 (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  btw_fifo_depth_tb #(
      .Width(32),
      .Depth(3)
  ) u_depth3 (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  btw_fifo_depth_tb #(
      .Width(32),
      .Depth(4)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  btw_fifo_depth_tb #(
      .Width(17),
      .Depth(7)
  ) u_depth7 (
      .clk   (clk),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  initial begin
    wait (&done);
    for (int i = 0; i < NumDepths; i++) begin
      $display("instance %0d: %0d passed, %0d failed", i, passed[i], failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "FIFO test failed");
    $finish;
  end

endmodule

bind btw_fifo btw_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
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
