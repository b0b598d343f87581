module btw_win_line_queue
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rec_valid,
    input  btw_rec_tok_t                   rec,
    input  logic                           vrd_valid,
    input  btw_verdict_e                   vrd,
    input  logic          [StampWidth-1:0] stamp,
    input  logic                           pop,
    output logic                           head_valid,
    output btw_win_tok_t                   head,
    output logic          [StampWidth-1:0] head_stamp,
    output btw_win_held_t                  held
);

  localparam int PtrWidth = $clog2(LineQueueDepth);

  typedef struct packed {
    btw_win_tok_t          tok;
    logic [StampWidth-1:0] stamp;
  } entry_t;

  entry_t                           slots             [LineQueueDepth];
  logic   [           PtrWidth-1:0] head_ptr;
  logic   [           PtrWidth-1:0] tail_ptr;
  logic   [LineQueueCountWidth-1:0] count;

  entry_t                           first_arrival;
  entry_t                           second_arrival;
  logic                             first_valid;
  logic                             second_valid;
  logic                             bypass;
  logic                             pop_slot;
  entry_t                           push_first;
  logic                             push_first_valid;
  logic                             push_second_valid;

  // arrivals in merge order, the record ahead of its verdict
  always_comb begin
    first_arrival = '0;
    second_arrival = '0;
    first_arrival.stamp = stamp;
    second_arrival.stamp = stamp;
    second_arrival.tok.is_vrd = 1'b1;
    second_arrival.tok.vrd = vrd;
    // record fields pass unselected, so the checks ahead of the merge do
    // not wait for the valid
    first_arrival.tok.is_vrd = !rec_valid;
    first_arrival.tok.rec = rec;
    first_arrival.tok.vrd = vrd;
  end

  assign first_valid = rec_valid || vrd_valid;
  assign second_valid = rec_valid && vrd_valid;

  assign head_valid = count != '0 || first_valid;
  assign head = count != '0 ? slots[head_ptr].tok : first_arrival.tok;
  assign head_stamp = count != '0 ? slots[head_ptr].stamp : stamp;

  // the first two tokens held from earlier cycles
  always_comb begin
    held.count = count;
    for (int k = 0; k < 2; k++) begin
      held.tok[k] = slots[head_ptr+PtrWidth'(k)].tok;
      held.age[k] = stamp - slots[head_ptr+PtrWidth'(k)].stamp;
    end
  end

  // an arrival taken straight into the merge slot is not queued
  assign bypass = count == '0 && pop;
  assign pop_slot = count != '0 && pop;
  assign push_first = bypass ? second_arrival : first_arrival;
  assign push_first_valid = bypass ? second_valid : first_valid;
  assign push_second_valid = !bypass && second_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      count    <= '0;
    end else begin
      tail_ptr <= tail_ptr + PtrWidth'(push_first_valid) + PtrWidth'(push_second_valid);
      head_ptr <= head_ptr + PtrWidth'(pop_slot);
      count <= count + LineQueueCountWidth'(push_first_valid) +
          LineQueueCountWidth'(push_second_valid) - LineQueueCountWidth'(pop_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (push_first_valid) slots[tail_ptr] <= push_first;
    if (push_second_valid) slots[tail_ptr+PtrWidth'(1)] <= second_arrival;
  end

endmodule
