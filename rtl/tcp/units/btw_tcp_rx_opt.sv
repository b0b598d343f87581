module btw_tcp_rx_opt
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     valid,
    input  logic                     first,
    input  logic [    BeatWidth-1:0] index,
    input  logic                     tag,
    input  logic [    DataWidth-1:0] prev_data,
    input  logic [    DataWidth-1:0] data,
    input  logic [PayStartWidth-1:0] area_end,
    output logic                     found,
    output logic [     MssWidth-1:0] value
);

  // Each beat walks the 8 option starts from byte 8*index-4 to 8*index+3, with the rest of the
  // beat as lookahead. The last 4 bytes of a frame are walked in no beat, and an MSS option
  // cannot start there, because the option area ends at byte 2 or 6 of a beat.
  localparam int Span = 8;
  localparam int Look = Span + 3;
  localparam logic [BeatWidth-1:0] FirstWindow = 7;
  localparam logic [7:0] KindEnd = 8'd0;
  localparam logic [7:0] KindNop = 8'd1;
  localparam logic [7:0] KindMss = 8'd2;
  localparam logic [7:0] MssLength = 8'd4;

  typedef logic [Span-1:0][Span-1:0] relation_t;

  function automatic relation_t compose(input relation_t a, input relation_t b);
    relation_t r;
    for (int i = 0; i < Span; i++) begin
      for (int j = 0; j < Span; j++) begin
        r[i][j] = 1'b0;
        for (int m = 0; m < Span; m++) r[i][j] = r[i][j] | (a[i][m] & b[m][j]);
      end
    end
    return r;
  endfunction

  logic [Look-1:0][7:0] bytes;

  always_comb begin
    for (int k = 0; k < Look; k++) begin
      bytes[k] = k < 4 ? prev_data[8*(k+4)+:8] : data[8*(k-4)+:8];
    end
  end

  // one option step from every start
  logic      [Span-1:0]      stops;
  logic      [Span-1:0]      leaves;
  logic      [Span-1:0][7:0] onward;
  logic      [Span-1:0]      mss_at;
  relation_t                 reach1;
  relation_t                 reach2;
  relation_t                 reach4;
  relation_t                 reach8;

  always_comb begin
    for (int k = 0; k < Span; k++) begin
      logic [7:0] kind;
      logic [7:0] size;
      logic [7:0] step;
      logic [8:0] room;
      kind = bytes[k];
      size = bytes[k+1];
      step = kind == KindNop ? 8'd1 : size;
      room = 9'(k) + 9'(step);
      // an end-of-list option or a length below 2 ends the walk
      stops[k] = kind == KindEnd || (kind != KindNop && size < 8'd2);
      leaves[k] = !stops[k] && room >= 9'(Span);
      onward[k] = 8'(room - 9'(Span));
      mss_at[k] = kind == KindMss && size == MssLength
          && 17'({index, 3'b000}) + 17'(k) <= 17'(area_end);
      for (int j = 0; j < Span; j++) begin
        reach1[k][j] = j == k || (j > k && !stops[k] && room == 9'(j));
      end
    end
    reach2 = compose(reach1, reach1);
    reach4 = compose(reach2, reach2);
    reach8 = compose(reach4, reach4);
  end

  // walk from the entry of this beat
  logic                walk_on;
  logic [         7:0] walk_skip;
  logic [    Span-1:0] entry;
  logic [    Span-1:0] visited;
  logic [    Span-1:0] hits;
  logic [    Span-1:0] pick;
  logic                exit_any;
  logic [         7:0] exit_skip;
  logic                hit_now;
  logic [MssWidth-1:0] value_now;
  logic                found_q;
  logic [MssWidth-1:0] value_q;

  always_comb begin
    entry = '0;
    if (valid && index >= FirstWindow && walk_on && walk_skip < 8'(Span)) begin
      entry[walk_skip[2:0]] = 1'b1;
    end
    for (int j = 0; j < Span; j++) begin
      visited[j] = 1'b0;
      for (int i = 0; i < Span; i++) visited[j] = visited[j] | (entry[i] & reach8[i][j]);
    end
    hits = visited & mss_at;
    pick = hits & ~(hits - 1'b1);
    hit_now = hits != '0;
    value_now = '0;
    exit_any = 1'b0;
    exit_skip = '0;
    for (int k = 0; k < Span; k++) begin
      if (pick[k]) value_now = value_now | {bytes[k+2], bytes[k+3]};
      if (visited[k] && leaves[k]) begin
        exit_any  = 1'b1;
        exit_skip = exit_skip | onward[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_on   <= 1'b0;
      walk_skip <= '0;
      found_q   <= 1'b0;
    end else if (valid) begin
      if (index < FirstWindow) begin
        walk_on   <= 1'b1;
        walk_skip <= tag ? 8'd6 : 8'd2;
      end else if (walk_on) begin
        if (walk_skip < 8'(Span)) begin
          walk_on   <= exit_any;
          walk_skip <= exit_skip;
        end else begin
          walk_skip <= walk_skip - 8'(Span);
        end
      end
      if (first) found_q <= 1'b0;
      else if (hit_now) found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid && hit_now && !found_q) value_q <= value_now;
  end

  // the first MSS option of the frame counts
  assign found = found_q || hit_now;
  assign value = found_q ? value_q : value_now;

endmodule
