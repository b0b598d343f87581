module btw_secded_fv #(
    parameter  int DataWidth = 64,
    localparam int CodeWidth = DataWidth + btw_pkg::secded_check_bits(DataWidth),
    localparam int PosWidth  = $clog2(CodeWidth) + 1
) (
    input logic                 clk,
    input logic [DataWidth-1:0] data,
    input logic [ PosWidth-1:0] first_flip,
    input logic [ PosWidth-1:0] second_flip
);

  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] first_mask;
  logic [CodeWidth-1:0] second_mask;

  btw_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data(data),
      .code(code)
  );

  assign first_mask  = CodeWidth'(1) << first_flip;
  assign second_mask = CodeWidth'(1) << second_flip;

  assume property (@(posedge clk) first_flip < PosWidth'(CodeWidth));
  assume property (@(posedge clk) second_flip < PosWidth'(CodeWidth));
  assume property (@(posedge clk) first_flip != second_flip);

  // the word as written, with one flip and with two
  logic [DataWidth-1:0] clean_data;
  logic [DataWidth-1:0] single_data;
  logic [DataWidth-1:0] double_data;
  logic clean_single;
  logic clean_double;
  logic single_single;
  logic single_double;
  logic double_single;
  logic double_double;

  btw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_clean (
      .code      (code),
      .data      (clean_data),
      .single_err(clean_single),
      .double_err(clean_double)
  );

  btw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_single (
      .code      (code ^ first_mask),
      .data      (single_data),
      .single_err(single_single),
      .double_err(single_double)
  );

  btw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_double (
      .code      (code ^ first_mask ^ second_mask),
      .data      (double_data),
      .single_err(double_single),
      .double_err(double_double)
  );

  assert property (@(posedge clk) clean_data == data && !clean_single && !clean_double);
  assert property (@(posedge clk) single_data == data && single_single && !single_double);
  assert property (@(posedge clk) double_double && !double_single);

endmodule
