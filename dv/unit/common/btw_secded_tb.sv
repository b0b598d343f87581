module btw_secded_tb;

  localparam int NumWidths = 7;
  localparam int DataWidths[NumWidths] = '{11, 32, 55, 64, 112, 163, 72};

  // check bits by the Hamming bound plus overall parity, worked out by hand
  localparam int CheckBits[NumWidths] = '{5, 7, 7, 8, 8, 9, 8};

  bit [NumWidths-1:0] done;
  int passed[NumWidths];
  int failed[NumWidths];

  for (genvar i = 0; i < NumWidths; i++) begin : g_width
    btw_secded_width_tb #(
        .DataWidth(DataWidths[i]),
        .CheckBits(CheckBits[i])
    ) u_width (
        .done  (done[i]),
        .passed(passed[i]),
        .failed(failed[i])
    );
  end

  int total_passed;
  int total_failed;

  initial begin
    wait (&done);
    for (int i = 0; i < NumWidths; i++) begin
      $display("width %0d: %0d passed, %0d failed", DataWidths[i], passed[i], failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "SECDED test failed");
    $finish;
  end

endmodule
