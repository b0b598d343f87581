// Data bit i sits at the i-th Hamming position that is not a power of two
// (3, 5, 6, 7, 9, ...). Check bit j covers the positions with bit j set, and
// the top bit makes the parity of the whole code word even. The check bit
// count is the Hamming bound as a constant expression, so the common cells
// import no block's package.
module btw_secded_enc #(
    parameter  int DataWidth = 64,
    localparam int CodeWidth = DataWidth + $clog2(DataWidth + $clog2(DataWidth + 1) + 1) + 1
) (
    input  logic [DataWidth-1:0] data,
    output logic [CodeWidth-1:0] code
);

  localparam int HammingBits = CodeWidth - DataWidth - 1;

  function automatic int data_position(input int index);
    int position = 0;
    for (int i = 0; i <= index; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  function automatic logic [DataWidth-1:0] cover_mask(input int check);
    logic [DataWidth-1:0] mask = '0;
    for (int i = 0; i < DataWidth; i++) mask[i] = ((data_position(i) >> check) & 1) != 0;
    return mask;
  endfunction

  logic [HammingBits-1:0] hamming;

  for (genvar j = 0; j < HammingBits; j++) begin : g_check
    localparam logic [DataWidth-1:0] Mask = cover_mask(j);
    assign hamming[j] = ^(data & Mask);
  end

  assign code = {^{hamming, data}, hamming, data};

endmodule
