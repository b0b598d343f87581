module btw_rx_parse_chk
  import btw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tready,
    input logic                  rec_valid,
    input logic [ SlotWidth-1:0] rec_slot,
    input logic [  SeqWidth-1:0] rec_seq,
    input logic                  vrd_valid,
    input logic [RxCounters-1:0] cnt_inc
);

  // records issued since the last verdict
  logic                 frame_open;
  logic [SlotWidth-1:0] last_slot;
  logic [ SeqWidth-1:0] last_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) frame_open <= 1'b0;
    else if (vrd_valid) frame_open <= 1'b0;
    else if (rec_valid) frame_open <= 1'b1;
    if (rec_valid) begin
      last_slot <= rec_slot;
      last_seq  <= rec_seq;
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready);

  a_ready_high_after_reset :
  assert property (@(posedge clk) rst_n |=> s_tready);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rec_valid, vrd_valid, cnt_inc}
  ));

  a_one_token_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_valid && vrd_valid));

  a_verdict_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_valid |-> frame_open);

  a_record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid [* 3]);

  a_record_numbers_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && frame_open |-> rec_slot == last_slot && rec_seq == last_seq + 1'b1);

  a_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_inc[CNT_RX_RECORDS] == rec_valid);

  a_frames_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_inc[CNT_RX_FRAMES] == vrd_valid);

endmodule

bind btw_rx_parse btw_rx_parse_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_tready (s_tready),
    .rec_valid(rec.rec_valid),
    .rec_slot (rec.rec.slot),
    .rec_seq  (rec.rec.seq),
    .vrd_valid(rec.vrd_valid),
    .cnt_inc  (cnt_inc)
);
