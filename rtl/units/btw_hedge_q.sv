module btw_hedge_q
  import btw_pkg::*;
#(
    parameter bit Coalesce = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
           btw_dec_if.queue                    dec,
           btw_ord_if.queue                    ord,
           btw_hop_if.src                      hop,
           btw_evt_if.src                      evt,
    input  logic                               gap_inhibit,
    input  logic                               host_inhibit,
    input  logic                               kill,
    input  logic                               arm,
    output logic                               armed,
    input  logic                               clordid_write,
    input  logic            [ClOrdIdWidth-1:0] clordid_value,
    output logic            [ClOrdIdWidth-1:0] clordid_next,
    output logic                               init_busy,
    output logic                               corr_inc,
    output logic                               uncorr_inc
);

  // stored order; signed units follow from side and quantity
  typedef struct packed {
    logic                     sell;
    logic [OrderQtyWidth-1:0] qty;
    logic [InstrWidth-1:0]    instrument;
  } order_word_t;

  localparam int OrderBits = $bits(order_word_t);
  localparam int OrderCode = OrderBits + secded_check_bits(OrderBits);
  localparam int OrderRamWidth = 80;
  localparam int FifoCode = UndWidth + secded_check_bits(UndWidth);
  localparam int FifoRamWidth = 16;
  localparam int CountWidth = UndWidth + 1;

  // lots are not carried into the message
  // verilator lint_off UNUSEDSIGNAL
  btw_decision_t decision;
  // verilator lint_on UNUSEDSIGNAL
  order_word_t decision_word;

  // per-underlying state
  logic [NumUnderlyings-1:0] order_valid;
  logic [NumUnderlyings-1:0] order_queued;
  logic [NumUnderlyings-1:0] abort_wait;

  // underlying FIFO, read stage and head
  logic [UndWidth-1:0] fifo_wr_ptr;
  logic [UndWidth-1:0] fifo_rd_ptr;
  logic [CountWidth-1:0] fifo_count;
  logic fifo_push;
  logic fifo_write;
  logic fifo_read;
  logic [FifoCode-1:0] dec_und_code;
  logic [FifoCode-1:0] sweep_und_code;
  logic [FifoCode-1:0] fifo_wr_code;
  // verilator lint_off UNUSEDSIGNAL
  // pad bits above the code word
  logic [FifoRamWidth-1:0] fifo_rd_word;
  logic [OrderRamWidth-1:0] order_rd_word;
  // verilator lint_on UNUSEDSIGNAL
  logic [UndWidth-1:0] read_und;
  logic read_single_err;
  logic read_double_err;
  logic read_loaded;
  logic read_present;
  logic read_to_head;
  logic read_consumed;

  logic head_loaded;
  logic head_pending;
  logic head_ready;
  logic [UndWidth-1:0] head_und;
  order_word_t head_word;
  logic [OrderCode-1:0] order_wr_code;
  order_word_t ram_word;
  logic ram_single_err;
  logic ram_double_err;
  logic ram_fill;

  // start and stale tracking
  logic [StartCountWidth-1:0] start_count;
  logic [UndWidth-1:0] last_und;

  // decision screening
  logic stale;
  logic abort_done;
  logic abort_reply;
  logic dec_waiting;
  logic dec_live;
  logic dec_queued;
  logic dec_set;
  logic dec_clear;
  logic dec_head;

  // start selection
  logic start_ok;
  logic head_live;
  logic head_has_word;
  logic head_waiting;
  logic head_start;
  logic head_eval;
  logic head_skip;
  logic head_leaving;
  logic path_clear;
  logic bypass_start;
  logic start_now;
  logic start_from_dec;
  logic enqueue;
  logic enqueue_late;
  logic direct_to_head;
  logic [UndWidth-1:0] start_und;
  order_word_t start_word;
  logic signed [OrderUnitsWidth-1:0] head_units;
  logic signed [OrderUnitsWidth-1:0] start_units;

  // rebuild after an uncorrectable queue word
  logic fifo_flush;
  logic rebuild;
  logic [UndWidth-1:0] sweep_und;
  logic sweep_step;
  logic sweep_hit;
  logic sweep_push;

  // error strobes
  logic fifo_corr_event;
  logic fifo_uncorr_event;
  logic ram_corr_event;
  logic ram_uncorr_event;
  logic [1:0] corr_owed;
  logic [1:0] uncorr_owed;
  logic [2:0] corr_total;
  logic [2:0] uncorr_total;

  assign decision = dec.decision;
  assign decision_word = '{
          sell: decision.sell,
          qty: decision.qty,
          instrument: decision.instrument
      };

  // validity lives in flops, so the RAMs need no clear after reset
  assign init_busy = 1'b0;

  // screen the decision
  assign stale = decision.und == last_und && decision.start_count != start_count;
  assign abort_done = ord.done && !ord.done_commit;
  assign abort_reply = dec.valid && decision.kind == OP_ABORT;
  assign dec_waiting = abort_wait[decision.und] || (abort_done && ord.done_und == decision.und);
  assign dec_live = dec.valid && !kill && !stale && (!dec_waiting || abort_reply);
  assign dec_queued = order_queued[decision.und];
  assign dec_head = head_loaded && head_und == decision.und;

  if (Coalesce) begin : g_coalesce
    assign dec_set   = dec_live && decision.order;
    assign dec_clear = dec_live && !decision.order;
  end else begin : g_slim
    logic msg_active;
    logic [UndWidth-1:0] active_und;
    logic dec_held;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        msg_active <= 1'b0;
        active_und <= '0;
      end else begin
        if (start_now) msg_active <= 1'b1;
        else if (ord.done) msg_active <= 1'b0;
        if (start_now) active_und <= start_und;
      end
    end

    // A queued or sending underlying keeps its order until an undo or abort
    // voids it. Decisions are dropped while disarmed, so the queue is empty at
    // ARM and its evaluations decide every underlying afresh.
    assign dec_held = dec_queued || (msg_active && !ord.done && active_und == decision.und);
    assign dec_set = dec_live && armed && !dec_held && decision.order;
    assign dec_clear = dec_live && dec_queued &&
        (decision.kind == OP_UNDO || decision.kind == OP_ABORT);
  end

  // start conditions
  assign start_ok = armed && !gap_inhibit && !host_inhibit && !ord.busy && !ord.done &&
      !dec.inflight_busy && !ord.start && !kill;

  // head of the queue, with this cycle's decision forwarded
  always_comb begin
    head_live = order_valid[head_und];
    if (dec_head && dec_set) head_live = 1'b1;
    if (dec_head && dec_clear) head_live = 1'b0;
  end

  assign head_has_word = head_ready || (dec_head && dec_set);
  assign head_waiting = abort_wait[head_und] && !(abort_reply && decision.und == head_und);
  assign head_start = head_loaded && head_live && head_has_word && !head_waiting && start_ok;

  if (Coalesce) begin : g_skip
    assign head_skip  = head_loaded && !head_live;
    assign head_eval  = 1'b0;
    assign path_clear = fifo_count == '0 && !read_present && (!head_loaded || !head_live);
  end else begin : g_eval
    assign head_skip  = 1'b0;
    assign head_eval  = head_loaded && !head_live && !head_waiting && start_ok;
    assign path_clear = fifo_count == '0 && !read_present && !head_loaded;
  end

  assign head_leaving = head_start || head_eval || head_skip;

  // bypass when nothing is ahead of the decision
  assign bypass_start = dec_set && !dec_queued && path_clear && start_ok;
  assign start_now = head_start || bypass_start;
  assign start_from_dec = bypass_start || (dec_head && dec_set);
  assign start_und = start_from_dec ? decision.und : head_und;
  assign start_word = start_from_dec ? decision_word : head_word;
  assign head_units = head_word.sell ? OrderUnitsWidth'(head_word.qty) :
      -OrderUnitsWidth'(head_word.qty);
  assign start_units = start_from_dec ? decision.amount : head_units;

  // queue placement
  assign enqueue = dec_set && !dec_queued && !bypass_start;
  assign read_present = read_loaded && !read_double_err;
  assign direct_to_head = enqueue && fifo_count == '0 && !read_present &&
      (!head_loaded || head_leaving);
  assign fifo_push = enqueue && !direct_to_head && !enqueue_late;
  assign fifo_write = fifo_push || sweep_push;
  assign read_to_head = read_present && (!head_loaded || head_leaving) && !kill;
  assign read_consumed = read_to_head || (read_loaded && read_double_err);
  assign fifo_read = fifo_count != '0 && (!read_loaded || read_consumed) && !kill;

  // underlying FIFO storage; both sources are encoded, so the push, which
  // settles late, only selects the code
  btw_secded_enc #(
      .DataWidth(UndWidth)
  ) u_fifo_enc (
      .data(decision.und),
      .code(dec_und_code)
  );

  btw_secded_enc #(
      .DataWidth(UndWidth)
  ) u_sweep_enc (
      .data(sweep_und),
      .code(sweep_und_code)
  );

  assign fifo_wr_code = fifo_push ? dec_und_code : sweep_und_code;

  btw_ram_1r1w #(
      .Depth(NumUnderlyings),
      .Width(FifoRamWidth)
  ) u_fifo_ram (
      .clk    (clk),
      .rd_en  (fifo_read),
      .rd_addr(fifo_rd_ptr),
      .rd_data(fifo_rd_word),
      .wr_en  (fifo_write),
      .wr_addr(fifo_wr_ptr),
      .wr_data(FifoRamWidth'(fifo_wr_code))
  );

  btw_secded_dec #(
      .DataWidth(UndWidth)
  ) u_fifo_dec (
      .code      (fifo_rd_word[FifoCode-1:0]),
      .data      (read_und),
      .single_err(read_single_err),
      .double_err(read_double_err)
  );

  // order storage, read every cycle for the underlying waiting to enter the head
  btw_secded_enc #(
      .DataWidth(OrderBits)
  ) u_order_enc (
      .data(decision_word),
      .code(order_wr_code)
  );

  btw_ram_1r1w #(
      .Depth(NumUnderlyings),
      .Width(OrderRamWidth)
  ) u_order_ram (
      .clk    (clk),
      .rd_en  (read_present),
      .rd_addr(read_und),
      .rd_data(order_rd_word),
      .wr_en  (dec_set),
      .wr_addr(decision.und),
      .wr_data(OrderRamWidth'(order_wr_code))
  );

  btw_secded_dec #(
      .DataWidth(OrderBits)
  ) u_order_dec (
      .code      (order_rd_word[OrderCode-1:0]),
      .data      (ram_word),
      .single_err(ram_single_err),
      .double_err(ram_double_err)
  );

  // a forwarded decision wins over the word read in the cycle before
  assign ram_fill = head_pending && !(dec_head && dec_set);

  // per-underlying bits
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      order_valid  <= '0;
      order_queued <= '0;
    end else begin
      if (dec_set) order_valid[decision.und] <= 1'b1;
      if (dec_clear) order_valid[decision.und] <= 1'b0;
      if (enqueue) order_queued[decision.und] <= 1'b1;
      if (ram_fill && ram_double_err) order_valid[head_und] <= 1'b0;
      if (bypass_start) order_valid[decision.und] <= 1'b0;
      if (head_leaving) begin
        order_valid[head_und]  <= 1'b0;
        order_queued[head_und] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_wait <= '0;
    end else begin
      if (abort_done) abort_wait[ord.done_und] <= 1'b1;
      if (abort_reply) abort_wait[decision.und] <= 1'b0;
    end
  end

  // FIFO pointers and read stage
  always_ff @(posedge clk) begin
    if (!rst_n || kill || fifo_flush) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
      read_loaded <= 1'b0;
    end else begin
      if (fifo_write) fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      if (fifo_read) fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      if (fifo_write != fifo_read) fifo_count <= fifo_write ? fifo_count + 1'b1 : fifo_count - 1'b1;
      if (fifo_read) read_loaded <= 1'b1;
      else if (read_consumed) read_loaded <= 1'b0;
    end
  end

  // An uncorrectable queue word loses its underlying, so the FIFO is emptied
  // and refilled from the queued bits in index order, one underlying in each
  // cycle whose decision does not push. The head keeps its underlying. A new
  // underlying at or above the sweep is left to the sweep, because a push now
  // would queue it twice, and one queued at the sweep point is forwarded.
  assign fifo_flush = fifo_uncorr_event;
  assign enqueue_late = fifo_flush || (rebuild && decision.und >= sweep_und);
  assign sweep_step = rebuild && !fifo_push;
  assign sweep_hit = (order_queued[sweep_und] && !(head_loaded && head_und == sweep_und)) ||
      (enqueue && !direct_to_head && decision.und == sweep_und);
  assign sweep_push = sweep_step && sweep_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      rebuild   <= 1'b0;
      sweep_und <= '0;
    end else if (fifo_flush) begin
      rebuild   <= 1'b1;
      sweep_und <= '0;
    end else if (sweep_step) begin
      sweep_und <= sweep_und + 1'b1;
      if (sweep_und == UndWidth'(NumUnderlyings - 1)) rebuild <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) evt.valid <= 1'b0;
    else evt.valid <= fifo_flush;
  end

  assign evt.event_data = '{w0: {EVT_QUEUE_REBUILD, 24'h0}, default: '0};

  // head register
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      head_loaded  <= 1'b0;
      head_pending <= 1'b0;
      head_ready   <= 1'b0;
      head_und     <= '0;
      head_word    <= '0;
    end else if (!head_loaded || head_leaving) begin
      head_loaded <= read_to_head || direct_to_head;
      if (read_to_head) begin
        head_und <= read_und;
        if (dec_set && decision.und == read_und) begin
          head_word    <= decision_word;
          head_ready   <= 1'b1;
          head_pending <= 1'b0;
        end else begin
          head_ready   <= 1'b0;
          head_pending <= 1'b1;
        end
      end else if (direct_to_head) begin
        head_und     <= decision.und;
        head_word    <= decision_word;
        head_ready   <= 1'b1;
        head_pending <= 1'b0;
      end else begin
        head_pending <= 1'b0;
      end
    end else if (dec_head && dec_set) begin
      head_word    <= decision_word;
      head_ready   <= 1'b1;
      head_pending <= 1'b0;
    end else if (head_pending) begin
      head_word    <= ram_word;
      head_ready   <= 1'b1;
      head_pending <= 1'b0;
    end
  end

  // start outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ord.start <= 1'b0;
      ord.order <= '0;
      hop.valid <= 1'b0;
      hop.op <= '0;
      dec.inflight_set <= 1'b0;
      dec.inflight <= '0;
    end else begin
      ord.start <= start_now;
      ord.order.und <= start_und;
      ord.order.sell <= start_word.sell;
      ord.order.qty <= start_word.qty;
      ord.order.amount <= start_units;
      ord.order.instrument <= start_word.instrument;
      ord.order.clordid <= clordid_next;
      hop.valid <= start_now || head_eval;
      // a voided order's evaluation goes as a start op with no units, because an
      // evaluate op would be answered to the host
      hop.op.kind <= OP_START;
      hop.op.und <= start_und;
      hop.op.amount <= start_now ? start_units : '0;
      dec.inflight_set <= start_now;
      dec.inflight.und <= start_und;
      dec.inflight.amount <= start_units;
    end
  end

  // start count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_count <= '0;
      last_und    <= '0;
    end else if (start_now) begin
      start_count <= start_count + 1'b1;
      last_und    <= start_und;
    end
  end

  // arming and client order ids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      clordid_next <= '0;
    end else begin
      if (kill) armed <= 1'b0;
      else if (arm) armed <= 1'b1;
      if (clordid_write) clordid_next <= clordid_value;
      else if (ord.done && ord.done_commit) clordid_next <= clordid_next + 1'b1;
    end
  end

  // error counting; the two words can fail in one cycle, so one strobe may be owed
  assign fifo_corr_event = read_to_head && read_single_err;
  assign fifo_uncorr_event = read_loaded && read_double_err && !kill;
  assign ram_corr_event = ram_fill && ram_single_err && !kill;
  assign ram_uncorr_event = ram_fill && ram_double_err && !kill;
  assign corr_total = 3'(corr_owed) + 3'(fifo_corr_event) + 3'(ram_corr_event);
  assign uncorr_total = 3'(uncorr_owed) + 3'(fifo_uncorr_event) + 3'(ram_uncorr_event);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_inc <= 1'b0;
      uncorr_inc <= 1'b0;
      corr_owed <= '0;
      uncorr_owed <= '0;
    end else begin
      corr_inc <= corr_total != '0;
      uncorr_inc <= uncorr_total != '0;
      corr_owed <= corr_total > 3'd3 ? 2'd3 : corr_total == '0 ? '0 : 2'(corr_total - 1'b1);
      uncorr_owed <= uncorr_total > 3'd3 ? 2'd3 : uncorr_total == '0 ? '0 : 2'(uncorr_total - 1'b1);
    end
  end

endmodule
