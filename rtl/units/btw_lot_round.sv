module btw_lot_round
  import btw_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           btw_op_if.lot   op,
           btw_dec_if.lot  dec,
           btw_host_if.lot host,
           btw_evt_if.src  evt,
    output logic           init_busy,
    output logic           corr_inc,
    output logic           uncorr_inc
);

  // lot table, read when the op is issued
  btw_lot_entry_t entry;
  logic entry_lost;

  btw_lot_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .early_valid(op.early_valid),
      .early      (op.early),
      .entry      (entry),
      .entry_lost (entry_lost),
      .init_busy  (init_busy),
      .corr_inc   (corr_inc),
      .uncorr_inc (uncorr_inc)
  );

  localparam int EventWordWidth = 32;
  localparam int TypeWidth = $bits(btw_evt_type_e);
  localparam int ReasonWidth = $bits(btw_freeze_e);
  localparam int EventPadWidth = EventWordWidth - TypeWidth - ReasonWidth - UndWidth;

  // rejected lot writes wait for stage 1, where their event is raised
  typedef struct packed {
    btw_lot_reject_e           reject;
    logic [LotWidth-1:0]       lot;
    logic [EventWordWidth-1:0] recip;
    logic [BandWidth-1:0]      band;
  } rejected_t;

  rejected_t rejected_pipe[PosLatency];

  always_ff @(posedge clk) begin
    rejected_pipe[0].reject <= op.early_valid && op.early.kind == OP_LOT_WRITE ?
        op.early.lot_reject : LOT_REJ_NONE;
    rejected_pipe[0].lot <= op.early.lot.lot;
    rejected_pipe[0].recip <= op.early.lot.recip[EventWordWidth-1:0];
    rejected_pipe[0].band <= op.early.lot.band;
    for (int i = 1; i < PosLatency; i++) rejected_pipe[i] <= rejected_pipe[i-1];
  end

  // stage 1 op
  logic present;
  btw_op_kind_e kind;
  logic [UndWidth-1:0] und;
  logic ends_order;

  assign present = op.late_valid && op.late.kind != OP_NONE;
  assign kind = op.late.kind;
  assign und = op.late.und;
  assign ends_order = kind == OP_COMMIT || kind == OP_ABORT;

  // Verible cannot parse the field name units, so the in-flight order is kept
  // in a view of btw_inflight_t with the same layout.
  typedef struct packed {
    logic [UndWidth-1:0]               und;
    logic signed [OrderUnitsWidth-1:0] amount;
  } inflight_view_t;

  // in-flight order and start count
  logic inflight_valid;
  inflight_view_t inflight;
  logic [StartCountWidth-1:0] start_count;
  logic signed [OrderUnitsWidth-1:0] inflight_units;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_valid <= 1'b0;
      start_count <= '0;
    end else begin
      if (dec.inflight_set) begin
        inflight_valid <= 1'b1;
        start_count <= start_count + 1'b1;
      end else if (present && ends_order) begin
        inflight_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec.inflight_set) inflight <= inflight_view_t'(dec.inflight);
  end

  assign dec.inflight_busy = inflight_valid;

  // The commit or abort that ends the order already sees the reduced
  // residual, so it decides without the in-flight units.
  assign inflight_units = inflight_valid && inflight.und == und && !ends_order ?
      inflight.amount : '0;

  // frozen flags
  logic [NumUnderlyings-1:0] frozen;
  logic pos_freeze;
  logic frozen_after;

  assign pos_freeze = op.late.freeze != FRZ_NONE;
  assign frozen_after = pos_freeze || entry_lost
      || (frozen[und] && kind != OP_UNFREEZE && kind != OP_CLEAR);

  always_ff @(posedge clk) begin
    if (!rst_n) frozen <= '0;
    else if (present) frozen[und] <= frozen_after;
  end

  // decision datapath
  logic order;
  logic sell;
  logic [LotWidth-1:0] lots;
  logic [OrderQtyWidth-1:0] qty;
  logic signed [OrderUnitsWidth-1:0] order_units;

  btw_lot_decide u_decide (
      .clk           (clk),
      .residual      (op.late.pos.residual),
      .net_hedge     (op.late.pos.net_hedge),
      .inflight_units(inflight_units),
      .hold          (frozen_after || kind == OP_CLEAR),
      .entry         (entry),
      .order         (order),
      .sell          (sell),
      .lots          (lots),
      .qty           (qty),
      .order_units   (order_units)
  );

  // op context beside the datapath
  typedef struct packed {
    logic                       host;
    btw_op_kind_e               kind;
    logic [UndWidth-1:0]        und;
    logic [StartCountWidth-1:0] start_count;
    btw_result_e                result;
    btw_pos_entry_t             pos;
    logic                       frozen;
    btw_lot_entry_t             lot;
  } context_t;

  logic [LotLatency-1:0] context_valid;
  context_t context_pipe[LotLatency];
  logic rejected;

  assign rejected = rejected_pipe[PosLatency-1].reject != LOT_REJ_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) context_valid <= '0;
    else context_valid <= {context_valid[LotLatency-2:0], present};
  end

  always_ff @(posedge clk) begin
    context_pipe[0].host <= kind inside {OP_ADJUST, OP_IOC, OP_POS_WRITE, OP_POS_READ,
        OP_LOT_WRITE, OP_LOT_READ, OP_UNFREEZE, OP_EVAL};
    context_pipe[0].kind <= kind;
    context_pipe[0].und <= und;
    context_pipe[0].start_count <= start_count;
    context_pipe[0].result <= rejected ? RES_REJECTED : RES_OK;
    context_pipe[0].pos <= op.late.pos;
    context_pipe[0].frozen <= frozen_after;
    context_pipe[0].lot <= entry;
    for (int i = 1; i < LotLatency; i++) context_pipe[i] <= context_pipe[i-1];
  end

  // outputs
  context_t done;

  assign done = context_pipe[LotLatency-1];

  assign dec.valid = context_valid[LotLatency-1];
  assign dec.decision = '{
          done.kind,
          done.und,
          order,
          sell,
          lots,
          qty,
          order_units,
          done.lot.instrument,
          done.start_count
      };

  assign host.rsp_valid = context_valid[LotLatency-1] && done.host;
  assign host.rsp.kind = done.kind;
  assign host.rsp.und = done.und;
  assign host.rsp.result = done.result;
  assign host.rsp.pos = done.pos;
  assign host.rsp.frozen = done.frozen;
  assign host.rsp.lot = done.lot;

  // events, raised as the op passes stage 1
  localparam int EventInputs = 3;
  localparam int EventDepth = 8;

  logic [EventInputs-1:0] event_push;
  btw_event_t event_in[EventInputs];
  // verilator lint_off UNUSEDSIGNAL
  // queue state for the bound checker
  logic [$clog2(EventDepth + 1)-1:0] event_count;
  logic event_overflow;
  // verilator lint_on UNUSEDSIGNAL

  function automatic btw_event_t frozen_event(input btw_freeze_e reason,
                                              input logic [UndWidth-1:0] frozen_und);
    btw_event_t result;
    result = '0;
    result.w0 = {EVT_FROZEN, reason, EventPadWidth'(0), frozen_und};
    return result;
  endfunction

  assign event_push[0] = present && pos_freeze;
  assign event_in[0] = frozen_event(op.late.freeze, und);
  assign event_push[1] = present && entry_lost;
  assign event_in[1] = frozen_event(FRZ_LOT_ECC, und);
  assign event_push[2] = present && rejected;
  assign event_in[2].w0 = {
    EVT_LOT_REJECTED, rejected_pipe[PosLatency-1].reject, EventPadWidth'(0), und
  };
  assign event_in[2].w1 = EventWordWidth'(rejected_pipe[PosLatency-1].lot);
  assign event_in[2].w2 = rejected_pipe[PosLatency-1].recip;
  assign event_in[2].w3 = rejected_pipe[PosLatency-1].band;

  btw_lot_events #(
      .Inputs(EventInputs),
      .Depth (EventDepth)
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (event_push),
      .push_event(event_in),
      .valid     (evt.valid),
      .event_data(evt.event_data),
      .count     (event_count),
      .overflow  (event_overflow)
  );

endmodule
