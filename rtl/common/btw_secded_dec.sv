module btw_secded_dec #(
    parameter  int DataWidth = 64,
    localparam int CodeWidth = DataWidth + $clog2(DataWidth + $clog2(DataWidth + 1) + 1) + 1
) (
    input  logic [CodeWidth-1:0] code,
    output logic [DataWidth-1:0] data,
    output logic                 single_err,
    output logic                 double_err
);

  localparam int HammingBits = CodeWidth - DataWidth - 1;
  localparam logic [HammingBits-1:0] LastPosition = HammingBits'(DataWidth + HammingBits);

  function automatic int data_position(input int index);
    int position = 0;
    for (int i = 0; i <= index; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  // syndrome from the recomputed check bits
  // verilator lint_off UNUSEDSIGNAL
  // the data half of the recomputed word is the input itself
  logic [CodeWidth-1:0] recoded;
  // verilator lint_on UNUSEDSIGNAL
  logic [HammingBits-1:0] syndrome;
  logic parity_error;
  logic syndrome_valid;

  btw_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data(code[DataWidth-1:0]),
      .code(recoded)
  );

  assign syndrome = recoded[DataWidth+:HammingBits] ^ code[DataWidth+:HammingBits];
  assign parity_error = ^code;

  // A syndrome past the last used position can only come from three or more
  // flips, so it is reported as uncorrectable rather than corrected.
  if (DataWidth + HammingBits == 2 ** HammingBits - 1) begin : g_full_code
    assign syndrome_valid = 1'b1;
  end else begin : g_short_code
    assign syndrome_valid = syndrome <= LastPosition;
  end

  assign single_err = parity_error && syndrome_valid;
  assign double_err = parity_error ? !syndrome_valid : syndrome != '0;

  // correction
  for (genvar i = 0; i < DataWidth; i++) begin : g_fix
    localparam logic [HammingBits-1:0] Position = HammingBits'(data_position(i));
    assign data[i] = code[i] ^ (parity_error && syndrome == Position);
  end

endmodule
