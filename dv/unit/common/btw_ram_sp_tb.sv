module btw_ram_sp_tb;

  localparam int NumShapes = 4;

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

  // option table
  btw_ram_sp_shape_tb #(
      .Depth    (16384),
      .Width    (55),
      .TileDepth(2048),
      .TileWidth(39),
      .Rows     (8),
      .Cols     (2)
  ) u_option (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  // lot table
  btw_ram_sp_shape_tb #(
      .Depth    (1024),
      .Width    (172),
      .TileDepth(256),
      .TileWidth(256),
      .Rows     (4),
      .Cols     (1)
  ) u_lot (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // flops, depth not a power of two
  btw_ram_sp_shape_tb #(
      .Depth  (100),
      .Width  (40),
      .InFlops(1'b1)
  ) u_flop (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // default shape
  btw_ram_sp_shape_tb #(
      .Depth    (1024),
      .Width    (64),
      .TileDepth(128),
      .TileWidth(64),
      .Rows     (8),
      .Cols     (1)
  ) u_default (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  initial begin
    wait (&done);
    for (int i = 0; i < NumShapes; i++) begin
      $display("shape %0d: %0d passed, %0d failed", i, passed[i], failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "one-port RAM test failed");
    $finish;
  end

endmodule
