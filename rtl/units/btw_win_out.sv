module btw_win_out
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          fill_push,
    input  btw_win_item_t fill_item,
    input  logic          verdict_push,
    input  btw_win_item_t verdict_item,
    output logic          out_valid,
    output btw_win_item_t out_item
);

  logic          live_valid_q;
  btw_win_item_t live_item_q;
  logic          verdict_empty;
  logic          verdict_pop;
  btw_win_item_t verdict_head;

  // verdict items wait for a cycle without a live fill. The bound checker
  // watches the queue's fill level.
  /* verilator lint_off PINCONNECTEMPTY */
  btw_fifo #(
      .Width($bits(btw_win_item_t)),
      .Depth(VerdictQueueDepth)
  ) u_verdict_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (verdict_push),
      .push_data(verdict_item),
      .full     (),
      .pop      (verdict_pop),
      .pop_data (verdict_head),
      .empty    (verdict_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign verdict_pop = !live_valid_q && !verdict_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_valid_q <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      live_valid_q <= fill_push;
      out_valid    <= live_valid_q || !verdict_empty;
    end
  end

  always_ff @(posedge clk) begin
    live_item_q <= fill_item;
    out_item    <= live_valid_q ? live_item_q : verdict_head;
  end

endmodule
