module btw_secded_width_tb #(
    parameter int DataWidth = 64,
    parameter int CheckBits = 8
) (
    output bit done,
    output int passed,
    output int failed
);

  localparam int CodeWidth = DataWidth + CheckBits;
  localparam int NumRandomWords = 40;
  localparam int NumRandomPairs = 200;

  logic [DataWidth-1:0] data;
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] received;
  logic [DataWidth-1:0] corrected;
  logic single_err;
  logic double_err;

  btw_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data(data),
      .code(code)
  );

  btw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code      (received),
      .data      (corrected),
      .single_err(single_err),
      .double_err(double_err)
  );

  // reference check bits, built from Hamming positions one data bit at a time
  function automatic logic [CheckBits-1:0] reference_check(input logic [DataWidth-1:0] word);
    int position = 0;
    int syndrome = 0;
    logic [CheckBits-2:0] hamming;
    for (int i = 0; i < DataWidth; i++) begin
      position++;
      while ($countones(position) == 1) position++;
      if (word[i]) syndrome ^= position;
    end
    hamming = (CheckBits - 1)'(syndrome);
    return {^{hamming, word}, hamming};
  endfunction

  function automatic logic [DataWidth-1:0] random_word();
    logic [DataWidth-1:0] word;
    logic [31:0] chunk;
    for (int i = 0; i < DataWidth; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic void tally(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("MISMATCH width %0d: %s", DataWidth, what);
    end
  endfunction

  task automatic encode(input logic [DataWidth-1:0] word);
    data = word;
    #1;
    tally(code[DataWidth-1:0] == word, $sformatf("data field of code for %h", word));
    tally(code[CodeWidth-1:DataWidth] == reference_check(word), $sformatf(
          "check bits %h for %h, expected %h",
          code[CodeWidth-1:DataWidth],
          word,
          reference_check(
              word
          )
          ));
  endtask

  // flip bits first and second of the current code word (-1 for none)
  task automatic decode(input int first, input int second);
    logic [CodeWidth-1:0] flips = '0;
    int flipped = 0;
    if (first >= 0) begin
      flips[first] = 1'b1;
      flipped++;
    end
    if (second >= 0) begin
      flips[second] = 1'b1;
      flipped++;
    end
    received = code ^ flips;
    #1;
    if (flipped < 2) begin
      tally(single_err == (flipped == 1) && !double_err && corrected == data, $sformatf(
            "flip %0d of %h gave data %h single %b double %b",
            first,
            data,
            corrected,
            single_err,
            double_err
            ));
    end else begin
      tally(!single_err && double_err, $sformatf(
            "flips %0d,%0d of %h gave single %b double %b",
            first,
            second,
            data,
            single_err,
            double_err
            ));
    end
  endtask

  task automatic all_singles();
    decode(-1, -1);
    for (int bit_index = 0; bit_index < CodeWidth; bit_index++) decode(bit_index, -1);
  endtask

  task automatic all_pairs();
    for (int first = 0; first < CodeWidth; first++) begin
      for (int second = first + 1; second < CodeWidth; second++) decode(first, second);
    end
  endtask

  task automatic random_pairs();
    for (int n = 0; n < NumRandomPairs; n++) begin
      int first = $urandom_range(CodeWidth - 1);
      int second = $urandom_range(CodeWidth - 2);
      if (second >= first) second++;
      decode(first, second);
    end
  endtask

  initial begin
    logic [DataWidth-1:0] patterns[$];

    tally($bits(code) == CodeWidth && $bits(u_enc.code) == CodeWidth, $sformatf(
          "code word of %0d bits", $bits(u_enc.code)));

    // zero data must give a zero code word
    encode('0);
    tally(code == '0, "zero data gives a nonzero code word");
    all_singles();
    all_pairs();

    encode('1);
    all_singles();
    all_pairs();

    patterns.push_back(DataWidth'({(DataWidth + 1) / 2{2'b01}}));
    patterns.push_back(DataWidth'({(DataWidth + 1) / 2{2'b10}}));
    patterns.push_back(DataWidth'(1));
    patterns.push_back(DataWidth'(1) << (DataWidth - 1));
    patterns.push_back(DataWidth'(1) << (DataWidth / 2));
    for (int n = 0; n < NumRandomWords; n++) patterns.push_back(random_word());

    encode(patterns[NumRandomWords/2]);
    all_pairs();

    foreach (patterns[n]) begin
      encode(patterns[n]);
      all_singles();
      random_pairs();
    end

    done = 1'b1;
  end

endmodule
