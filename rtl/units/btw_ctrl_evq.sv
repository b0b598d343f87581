module btw_ctrl_evq
  import btw_pkg::*;
#(
    localparam int CountWidth = $clog2(EvtQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    btw_evt_if.ctrl evt_win,
    btw_evt_if.buffered_ctrl evt_pos,
    btw_evt_if.ctrl evt_lot,
    btw_evt_if.ctrl evt_tx,
    btw_evt_if.ctrl evt_queue,

    input  logic                        pop,
    output logic       [CountWidth-1:0] count,
    output btw_event_t                  head,

    output logic overflow,
    output logic index_lost,
    output logic drop_inc,
    output logic corr_inc,
    output logic uncorr_inc
);

  localparam int Sources = 5;
  localparam int SourceDepth = 4;
  localparam int ArrivalDepth = Sources * SourceDepth;
  localparam int SourceCountWidth = $clog2(SourceDepth + 1);
  localparam int ArrivalCountWidth = $clog2(ArrivalDepth + 1);
  localparam int HalfWidth = EventBits / 2;
  localparam int HalfCode = HalfWidth + secded_check_bits(HalfWidth);
  localparam int PtrWidth = $clog2(EvtQueueDepth);
  localparam logic [1:0] BufferDepth = 2'd2;
  localparam logic [CountWidth-1:0] CriticalLimit = CountWidth'(EvtQueueDepth);
  localparam logic [CountWidth-1:0] InfoLimit = CountWidth'(EvtQueueDepth - EvtCriticalReserve);

  // source FIFOs, one per unit, in drain order
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_taken;
  logic source_lost;
  btw_event_t source_event[Sources];
  logic [Sources-1:0] source_pop;
  logic [Sources-1:0] source_full;
  logic [Sources-1:0] source_empty;
  logic [Sources-1:0][SourceCountWidth-1:0] source_count;
  btw_event_t source_head[Sources];

  assign source_valid = {
    evt_queue.valid, evt_tx.valid, evt_lot.valid, evt_pos.valid, evt_win.valid
  };
  assign source_event[0] = evt_win.event_data;
  assign source_event[1] = evt_pos.event_data;
  assign source_event[2] = evt_lot.event_data;
  assign source_event[3] = evt_tx.event_data;
  assign source_event[4] = evt_queue.event_data;

  // An event that finds its FIFO full is lost and reported as an overflow, and
  // its bit stays out of the arrival mask so the mask matches what was stored.
  assign source_taken = source_valid & (~source_full | source_pop);
  assign source_lost = (source_valid & ~source_taken) != '0;

  for (genvar s = 0; s < Sources; s++) begin : g_source
    btw_fifo #(
        .Width(EventBits),
        .Depth(SourceDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (source_taken[s]),
        .push_data(source_event[s]),
        .full     (source_full[s]),
        .pop      (source_pop[s]),
        .pop_data (source_head[s]),
        .empty    (source_empty[s]),
        .count    (source_count[s])
    );
  end

  assign index_lost = evt_pos.valid && evt_pos.event_data.w0[31:24] == 8'(EVT_OPT_INDEX_LOST);

  // The mask of sources that raised an event in one cycle is queued too, so
  // events leave in cycle order and, within a cycle, in source order.
  logic [Sources-1:0] arrival_head;
  logic arrival_empty;
  logic arrival_full;
  logic arrival_push;
  logic arrival_pop;
  logic [ArrivalCountWidth-1:0] arrival_count;
  logic [Sources-1:0] served;
  logic [Sources-1:0] waiting;
  logic [Sources-1:0] pick;

  assign arrival_push = source_taken != '0;

  btw_fifo #(
      .Width(Sources),
      .Depth(ArrivalDepth)
  ) u_arrival (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (arrival_push),
      .push_data(source_taken),
      .full     (arrival_full),
      .pop      (arrival_pop),
      .pop_data (arrival_head),
      .empty    (arrival_empty),
      .count    (arrival_count)
  );

  assign waiting = arrival_empty ? '0 : arrival_head & ~served;
  assign pick = waiting & -waiting;
  assign source_pop = pick;
  assign arrival_pop = waiting != '0 && (waiting & ~pick) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) served <= '0;
    else if (arrival_pop) served <= '0;
    else served <= served | pick;
  end

  // The drained event is registered before admission, which keeps the
  // source select apart from the check-bit encoder in front of the RAM.
  logic drain_valid;
  btw_event_t drain_event;
  btw_event_t picked_event;
  logic drain_critical;
  logic admit;

  always_comb begin
    picked_event = '0;
    for (int s = 0; s < Sources; s++) begin
      if (pick[s]) picked_event = source_head[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) drain_valid <= 1'b0;
    else drain_valid <= pick != '0;
  end

  always_ff @(posedge clk) begin
    if (pick != '0) drain_event <= picked_event;
  end

  // admission
  assign drain_critical = evt_is_critical(drain_event.w0[31:24]);
  assign admit = drain_valid && count < (drain_critical ? CriticalLimit : InfoLimit);
  // position events are critical, so one lost in their own buffer counts as lost here,
  // as does any event lost at a full source FIFO
  assign overflow = drain_valid && drain_critical && !admit || evt_pos.overflow || source_lost;
  assign drop_inc = drain_valid && !drain_critical && !admit;

  // The two oldest events are held in flops, so the next one is ready as
  // soon as the head is popped. Older events than those in flight through
  // the RAM never bypass it.
  logic [BufferDepth-1:0] buffer_valid;
  btw_event_t buffer[BufferDepth];
  logic [CountWidth-1:0] ram_count;
  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;
  logic read_pending;
  logic do_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic buffer_push;
  btw_event_t buffer_data;
  logic [1:0] buffer_used;

  assign do_pop = pop && buffer_valid[0];
  assign buffer_used = 2'(buffer_valid[0]) + 2'(buffer_valid[1]) + 2'(read_pending) - 2'(do_pop);
  assign bypass = admit && ram_count == '0 && !read_pending && buffer_used < BufferDepth;
  assign ram_write = admit && !bypass;
  assign ram_read = ram_count != '0 && buffer_used < BufferDepth;

  // protected store
  logic [2*HalfCode-1:0] ram_wdata;
  logic [2*HalfCode-1:0] ram_rdata;
  btw_event_t read_event;
  logic [1:0] read_single;
  logic [1:0] read_double;

  btw_secded_enc #(
      .DataWidth(HalfWidth)
  ) u_enc_low (
      .data(drain_event[HalfWidth-1:0]),
      .code(ram_wdata[HalfCode-1:0])
  );

  btw_secded_enc #(
      .DataWidth(HalfWidth)
  ) u_enc_high (
      .data(drain_event[EventBits-1:HalfWidth]),
      .code(ram_wdata[2*HalfCode-1:HalfCode])
  );

  btw_ram_1r1w #(
      .Depth(EvtQueueDepth),
      .Width(2 * HalfCode)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(read_ptr),
      .rd_data(ram_rdata),
      .wr_en  (ram_write),
      .wr_addr(write_ptr),
      .wr_data(ram_wdata)
  );

  btw_secded_dec #(
      .DataWidth(HalfWidth)
  ) u_dec_low (
      .code      (ram_rdata[HalfCode-1:0]),
      .data      (read_event[HalfWidth-1:0]),
      .single_err(read_single[0]),
      .double_err(read_double[0])
  );

  btw_secded_dec #(
      .DataWidth(HalfWidth)
  ) u_dec_high (
      .code      (ram_rdata[2*HalfCode-1:HalfCode]),
      .data      (read_event[EventBits-1:HalfWidth]),
      .single_err(read_single[1]),
      .double_err(read_double[1])
  );

  assign corr_inc = read_pending && read_single != '0;
  assign uncorr_inc = read_pending && read_double != '0;

  // output buffer
  assign buffer_push = bypass || read_pending;
  assign buffer_data = read_pending ? read_event : drain_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid <= '0;
    end else begin
      if (do_pop) begin
        buffer_valid[0] <= buffer_valid[1] || buffer_push;
        buffer_valid[1] <= buffer_valid[1] && buffer_push;
      end else if (buffer_push) begin
        buffer_valid[0] <= 1'b1;
        buffer_valid[1] <= buffer_valid[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_pop) begin
      buffer[0] <= buffer_valid[1] ? buffer[1] : buffer_data;
      if (buffer_valid[1] && buffer_push) buffer[1] <= buffer_data;
    end else if (buffer_push) begin
      if (buffer_valid[0]) buffer[1] <= buffer_data;
      else buffer[0] <= buffer_data;
    end
  end

  assign head = buffer_valid[0] ? buffer[0] : '0;

  // pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count        <= '0;
      ram_count    <= '0;
      write_ptr    <= '0;
      read_ptr     <= '0;
      read_pending <= 1'b0;
    end else begin
      count        <= count + CountWidth'(admit) - CountWidth'(do_pop);
      ram_count    <= ram_count + CountWidth'(ram_write) - CountWidth'(ram_read);
      read_pending <= ram_read;
      if (ram_write) write_ptr <= write_ptr + 1'b1;
      if (ram_read) read_ptr <= read_ptr + 1'b1;
    end
  end

endmodule
