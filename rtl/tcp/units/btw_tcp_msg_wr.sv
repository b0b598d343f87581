module btw_tcp_msg_wr
  import btw_tcp_pkg::*;
#(
    localparam int BeatBytesWidth = $clog2(KeepWidth + 1),
    localparam int QueueDepth = 4,
    localparam int QueueCountWidth = $clog2(QueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                      beat_valid,
    input logic                      beat_first,
    input logic                      beat_end,
    input logic                      beat_commit,
    input logic [     ConnWidth-1:0] beat_conn,
    input logic [BufOffsetWidth-1:0] beat_offset,
    input logic [BeatBytesWidth-1:0] beat_bytes,
    input logic [     DataWidth-1:0] beat_data,

    input logic                 decide_commit,
    input logic [ConnWidth-1:0] decide_conn,

    output logic idle,

    btw_tcp_bufwr_if.src bufwr
);

  localparam int LaneWidth = $clog2(BufWordBytes);
  localparam int WordIndexWidth = BufOffsetWidth - LaneWidth;
  localparam int PtrWidth = $clog2(QueueDepth);
  localparam int SpanBytes = 2 * BufWordBytes;

  typedef logic [BufWordBytes-1:0][7:0] word_t;

  // input stage
  logic                                          in_valid;
  logic                                          in_first;
  logic                                          in_end;
  logic                                          in_commit;
  logic  [      ConnWidth-1:0]                   in_conn;
  logic  [ BufOffsetWidth-1:0]                   in_offset;
  logic  [ BeatBytesWidth-1:0]                   in_bytes;
  logic  [      DataWidth-1:0]                   in_data;
  logic                                          dec_valid;
  logic  [      ConnWidth-1:0]                   dec_conn;

  // words being assembled
  word_t [       NumConns-1:0]                   tail;
  word_t                                         held_word;
  word_t                                         work;
  word_t                                         base;
  word_t                                         low_word;
  word_t                                         high_word;
  word_t                                         final_word;

  logic  [      LaneWidth-1:0]                   lane;
  logic  [ WordIndexWidth-1:0]                   word_index;
  logic  [      LaneWidth+1:0]                   stop_lane;
  logic  [      SpanBytes-1:0][             7:0] spread;
  logic  [      SpanBytes-1:0]                   lane_mask;
  logic                                          complete;
  logic                                          push_low;
  logic                                          push_high;
  logic  [   BufAddrWidth-1:0]                   addr_low;
  logic  [   BufAddrWidth-1:0]                   addr_high;

  // write queue
  logic  [     QueueDepth-1:0][BufAddrWidth-1:0] queue_addr;
  word_t [     QueueDepth-1:0]                   queue_data;
  logic  [QueueCountWidth-1:0]                   queue_count;
  logic  [       PtrWidth-1:0]                   head;
  logic  [       PtrWidth-1:0]                   tail_ptr;
  logic  [       PtrWidth-1:0]                   tail_next;
  logic                                          pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      dec_valid <= 1'b0;
    end else begin
      in_valid  <= beat_valid;
      dec_valid <= decide_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      in_first  <= beat_first;
      in_end    <= beat_end;
      in_commit <= beat_commit;
      in_conn   <= beat_conn;
      in_offset <= beat_offset;
      in_bytes  <= beat_bytes;
      in_data   <= beat_data;
    end
    if (decide_commit) dec_conn <= decide_conn;
  end

  // place the beat at its lanes
  assign lane = in_offset[LaneWidth-1:0];
  assign word_index = in_offset[BufOffsetWidth-1:LaneWidth];
  assign stop_lane = {2'b00, lane} + {{(LaneWidth + 2 - BeatBytesWidth) {1'b0}}, in_bytes};
  assign spread = {{(SpanBytes * 8 - DataWidth) {1'b0}}, in_data} << (8 * lane);
  assign lane_mask = ((SpanBytes'(1) << in_bytes) - 1'b1) << lane;
  assign base = in_first ? tail[in_conn] : work;

  always_comb begin
    for (int l = 0; l < BufWordBytes; l++) begin
      low_word[l]  = lane_mask[l] ? spread[l] : base[l];
      high_word[l] = spread[BufWordBytes+l];
    end
  end

  assign complete   = stop_lane >= (LaneWidth + 2)'(BufWordBytes);
  assign final_word = complete ? high_word : low_word;
  assign push_low   = in_valid && (complete || in_end);
  assign push_high  = in_valid && in_end && stop_lane > (LaneWidth + 2)'(BufWordBytes);
  assign addr_low   = {in_conn, word_index};
  assign addr_high  = {in_conn, word_index + 1'b1};

  always_ff @(posedge clk) begin
    if (in_valid) work <= final_word;
    if (in_valid && in_end && !in_commit) held_word <= final_word;
    for (int c = 0; c < NumConns; c++) begin
      if (in_valid && in_end && in_commit && in_conn == ConnWidth'(c)) tail[c] <= final_word;
      if (dec_valid && dec_conn == ConnWidth'(c)) tail[c] <= held_word;
    end
  end

  // queue toward the buffer, up to two words a cycle in and one out
  assign pop = bufwr.valid && bufwr.ready;
  assign tail_next = tail_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head        <= '0;
      tail_ptr    <= '0;
      queue_count <= '0;
    end else begin
      head <= head + PtrWidth'(pop);
      tail_ptr <= tail_ptr + PtrWidth'(push_low) + PtrWidth'(push_high);
      queue_count <= queue_count + QueueCountWidth'(push_low) + QueueCountWidth'(push_high) -
          QueueCountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_low) begin
      queue_addr[tail_ptr] <= addr_low;
      queue_data[tail_ptr] <= low_word;
    end
    if (push_high) begin
      queue_addr[tail_next] <= addr_high;
      queue_data[tail_next] <= high_word;
    end
  end

  assign bufwr.valid = queue_count != '0;
  assign bufwr.addr = queue_addr[head];
  assign bufwr.data = queue_data[head];

  assign idle = !in_valid && queue_count == '0;

endmodule
