module btw_win_ffs
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic [WindowSize-1:0] bits,
    input  logic [  IdxWidth-1:0] start,
    output logic                  found,
    output logic [  IdxWidth-1:0] index,
    output logic [  IdxWidth-1:0] distance,
    output logic [WindowSize-1:0] run
);

  // slot positions with index bit b set, for encoding a one-hot slot
  function automatic logic [IdxWidth-1:0][WindowSize-1:0] index_masks();
    logic [IdxWidth-1:0][WindowSize-1:0] masks;
    for (int b = 0; b < IdxWidth; b++) begin
      for (int p = 0; p < WindowSize; p++) masks[b][p] = p[b];
    end
    return masks;
  endfunction

  localparam logic [IdxWidth-1:0][WindowSize-1:0] IndexMasks = index_masks();

  // bit p is set when any bit up to p is, in log2 steps
  function automatic logic [WindowSize-1:0] prefix_or(logic [WindowSize-1:0] value);
    for (int step = 0; step < IdxWidth; step++) value = value | (value << (1 << step));
    return value;
  endfunction

  logic [WindowSize-1:0] at_or_after;
  logic [WindowSize-1:0] upper_bits;
  logic [WindowSize-1:0] lower_bits;
  logic [WindowSize-1:0] upper_seen;
  logic [WindowSize-1:0] lower_seen;
  logic                  upper_found;
  logic [WindowSize-1:0] first;

  assign at_or_after = {WindowSize{1'b1}} << start;
  assign upper_bits = bits & at_or_after;
  assign lower_bits = bits & ~at_or_after;
  assign upper_seen = prefix_or(upper_bits);
  assign lower_seen = prefix_or(lower_bits);
  assign upper_found = upper_seen[WindowSize-1];

  // first set bit from the start on, wrapping past the top slot
  assign first = upper_found ? upper_bits & ~(upper_seen << 1) : lower_bits & ~(lower_seen << 1);
  assign run = upper_found ? at_or_after & ~upper_seen : at_or_after | ~lower_seen;
  assign found = upper_found || lower_seen[WindowSize-1];

  always_comb begin
    for (int b = 0; b < IdxWidth; b++) index[b] = |(first & IndexMasks[b]);
  end

  assign distance = index - start;

endmodule
