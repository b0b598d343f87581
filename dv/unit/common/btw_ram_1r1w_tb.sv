module btw_ram_1r1w_tb;

  localparam int NumShapes = 5;

  logic clk;
  bit [NumShapes-1:0] done;
  int passed[NumShapes];
  int failed[NumShapes];
  int total_passed;
  int total_failed;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // positions
  btw_ram_1r1w_shape_tb #(
      .Depth    (1024),
      .Width    (120),
      .TileDepth(128),
      .TileWidth(64),
      .Rows     (8),
      .Cols     (2)
  ) u_position (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  // unstarted orders
  btw_ram_1r1w_shape_tb #(
      .Depth    (1024),
      .Width    (80),
      .TileDepth(128),
      .TileWidth(64),
      .Rows     (8),
      .Cols     (2)
  ) u_unstarted (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // order FIFO
  btw_ram_1r1w_shape_tb #(
      .Depth    (1024),
      .Width    (16),
      .TileDepth(128),
      .TileWidth(64),
      .Rows     (8),
      .Cols     (1)
  ) u_order (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // event queue
  btw_ram_1r1w_shape_tb #(
      .Depth    (64),
      .Width    (144),
      .TileDepth(64),
      .TileWidth(64),
      .Rows     (1),
      .Cols     (3)
  ) u_event (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  // flops, exactly at the size limit
  btw_ram_1r1w_shape_tb #(
      .Depth  (64),
      .Width  (64),
      .InFlops(1'b1)
  ) u_flop (
      .clk   (clk),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  initial begin
    wait (&done);
    for (int i = 0; i < NumShapes; i++) begin
      $display("shape %0d: %0d passed, %0d failed", i, passed[i], failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "1R1W RAM test failed");
    $finish;
  end

endmodule
