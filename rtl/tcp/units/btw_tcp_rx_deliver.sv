module btw_tcp_rx_deliver
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  btw_tcp_rx_beat_t  beat,
    input  btw_tcp_rx_plan_t  plan,
    input  logic              verdict_good,
    output logic              push,
    output btw_tcp_rx_entry_t push_entry
);

  localparam logic [ByteCountWidth-1:0] FullBeat = '1;

  function automatic logic [DataWidth-1:0] keep_bytes(input logic [DataWidth-1:0] data,
                                                      input logic [ByteCountWidth-1:0] bytes);
    logic [DataWidth-1:0] kept;
    for (int b = 0; b < KeepWidth; b++) kept[8*b+:8] = b <= int'(bytes) ? data[8*b+:8] : 8'h00;
    return kept;
  endfunction

  // delivery stage, one cycle behind the parse stage, so that the plan of the decision beat and
  // the verdict of the last beat are registers here
  logic                 y_valid;
  logic                 y_first;
  logic                 y_last;
  logic [BeatWidth-1:0] y_index;
  logic [DataWidth-1:0] y_data;
  logic [DataWidth-1:0] y_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) y_valid <= 1'b0;
    else y_valid <= beat.valid;
    if (beat.valid) begin
      y_first <= beat.first;
      y_last  <= beat.last;
      y_index <= beat.index;
      y_data  <= beat.data;
    end
    if (y_valid) y_prev <= y_data;
  end

  // Output beat r of the frame holds the bytes from lane shift of beat r-1 to lane shift-1 of
  // beat r. A payload that ends at or past lane shift of the last beat has one more output beat
  // there, the spill.
  logic [DataWidth-1:0] joined;
  logic [DataWidth-1:0] spill;
  logic                 in_payload;
  logic                 is_final;
  logic                 spill_on;
  logic                 ending;

  always_comb begin
    joined = DataWidth'({y_data, y_prev} >> {plan.shift, 3'b000});
    spill = y_data >> {plan.shift, 3'b000};
    in_payload = y_valid && plan.deliver && y_index > plan.open_beat && y_index <= plan.final_beat;
    is_final = y_index == plan.final_beat;
    spill_on = y_valid && plan.deliver && y_last && y_index >= plan.open_beat
        && y_index < plan.final_beat;
    ending = y_valid && y_last;
  end

  // The last output beat of a segment waits in the tail for the verdict and goes out in the cycle
  // after the last frame beat, when no middle beat is pushed.
  logic                      mid_push;
  logic                      pushed_any;
  logic                      tail_valid;
  logic                      tail_ready;
  logic                      tail_user;
  logic [ByteCountWidth-1:0] tail_bytes;
  logic [     DataWidth-1:0] tail_data;
  logic [     ConnWidth-1:0] tail_dest;
  logic                      tail_push;
  logic                      tail_new;
  logic                      tail_held;
  logic                      cut;
  logic                      arm;

  // a cut frame that never reached the end of its payload closes its packet with one zero byte
  always_comb begin
    mid_push  = in_payload && !is_final;
    tail_push = tail_ready && !mid_push;
    tail_new  = (in_payload && is_final) || spill_on;
    tail_held = tail_valid && !tail_ready;
    cut       = ending && !tail_held && !tail_new && (pushed_any || mid_push);
    arm       = ending && (tail_held || tail_new || cut);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_any <= 1'b0;
      tail_valid <= 1'b0;
      tail_ready <= 1'b0;
    end else begin
      if (y_valid && y_first) pushed_any <= mid_push;
      else if (mid_push) pushed_any <= 1'b1;
      if (tail_push) begin
        tail_valid <= 1'b0;
        tail_ready <= 1'b0;
      end
      if (tail_new) tail_valid <= 1'b1;
      if (arm) begin
        tail_valid <= 1'b1;
        tail_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_payload && is_final) begin
      tail_data  <= keep_bytes(joined, plan.final_bytes);
      tail_bytes <= plan.final_bytes;
    end else if (spill_on) begin
      tail_data  <= keep_bytes(spill, plan.final_bytes);
      tail_bytes <= plan.final_bytes;
    end else if (cut) begin
      tail_data  <= '0;
      tail_bytes <= '0;
    end
    if (tail_new || cut) tail_dest <= plan.conn;
    if (arm) tail_user <= !verdict_good;
  end

  // push register
  always_ff @(posedge clk) begin
    if (!rst_n) push <= 1'b0;
    else push <= mid_push || tail_push;
    if (mid_push) begin
      push_entry.dest  <= plan.conn;
      push_entry.user  <= 1'b0;
      push_entry.last  <= 1'b0;
      push_entry.bytes <= FullBeat;
      push_entry.data  <= joined;
    end else if (tail_push) begin
      push_entry.dest  <= tail_dest;
      push_entry.user  <= tail_user;
      push_entry.last  <= 1'b1;
      push_entry.bytes <= tail_bytes;
      push_entry.data  <= tail_data;
    end
  end

endmodule
