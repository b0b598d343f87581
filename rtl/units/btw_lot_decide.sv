module btw_lot_decide
  import btw_pkg::*;
(
    input  logic                                 clk,
    input  logic signed    [  ResidualWidth-1:0] residual,
    input  logic signed    [  NetHedgeWidth-1:0] net_hedge,
    input  logic signed    [OrderUnitsWidth-1:0] inflight_units,
    input  logic                                 hold,
    // verilator lint_off UNUSEDSIGNAL
    // the instrument travels beside the datapath
    input  btw_lot_entry_t                       entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 order,
    output logic                                 sell,
    output logic           [       LotWidth-1:0] lots,
    output logic           [  OrderQtyWidth-1:0] qty,
    output logic signed    [OrderUnitsWidth-1:0] order_units
);

  localparam int WideWidth = ResidualWidth + 1;
  localparam int DividendWidth = LotWidth + FracBits;
  localparam int MagnitudeWidth = DividendWidth + FracBits;
  localparam int QuotientWidth = FracBits + 1;

  typedef logic [WideWidth-1:0] wide_t;

  // Four operands through two carry-save rows and one carry-propagate add.
  // The ones argument (0 to 3) fills the free low bits of both carry rows and
  // the carry-in, which is where the +1 of each inverted operand goes.
  function automatic wide_t wide_sum(input wide_t a, input wide_t b, input wide_t c, input wide_t d,
                                     input logic [1:0] ones);
    wide_t save_1;
    wide_t carry_1;
    wide_t save_2;
    wide_t carry_2;
    save_1 = a ^ b ^ c;
    carry_1 = {
      (a[WideWidth-2:0] & b[WideWidth-2:0]) | (a[WideWidth-2:0] & c[WideWidth-2:0])
        | (b[WideWidth-2:0] & c[WideWidth-2:0]),
      ones > 2'd0
    };
    save_2 = save_1 ^ carry_1 ^ d;
    carry_2 = {
      (save_1[WideWidth-2:0] & carry_1[WideWidth-2:0])
        | (save_1[WideWidth-2:0] & d[WideWidth-2:0])
        | (carry_1[WideWidth-2:0] & d[WideWidth-2:0]),
      ones > 2'd1
    };
    return save_2 + carry_2 + wide_t'(ones > 2'd2);
  endfunction

  // stage 1 operands
  wide_t residual_wide;
  wide_t inflight_scaled;
  wide_t band_scaled;
  wide_t lot_limit;
  wide_t net_wide;
  wide_t inflight_wide;
  wide_t cap_wide;
  wide_t lot_scaled;

  assign residual_wide = $unsigned(WideWidth'(residual));
  assign inflight_scaled = $unsigned(WideWidth'(inflight_units)) << FracBits;
  assign band_scaled = WideWidth'({entry.band, {FracBits{1'b0}}});
  assign lot_limit = WideWidth'({entry.lot, {2 * FracBits{1'b0}}});
  assign net_wide = $unsigned(WideWidth'(net_hedge));
  assign inflight_wide = $unsigned(WideWidth'(inflight_units));
  assign cap_wide = WideWidth'(entry.pos_cap);
  assign lot_scaled = WideWidth'({entry.lot, {FracBits{1'b0}}});

  // effective residual and its negation
  logic [MagnitudeWidth-1:0] effective;
  wide_t negated;

  assign effective = MagnitudeWidth'(wide_sum(residual_wide, ~inflight_scaled, '0, '0, 2'd1));
  assign negated   = wide_sum(~residual_wide, inflight_scaled, '0, '0, 2'd1);

  // band and saturation, both sides at once
  wide_t sell_band;
  wide_t buy_band;
  wide_t sell_limit;
  wide_t buy_limit;

  assign sell_band  = wide_sum(residual_wide, ~inflight_scaled, ~band_scaled, '0, 2'd2);
  assign buy_band   = wide_sum(~residual_wide, inflight_scaled, ~band_scaled, '0, 2'd2);
  assign sell_limit = wide_sum(residual_wide, ~inflight_scaled, ~lot_limit, '0, 2'd2);
  assign buy_limit  = wide_sum(~residual_wide, inflight_scaled, ~lot_limit, '0, 2'd2);

  // headroom P for either side, with P <= 0 and P >= lot x 65,536 tested apart
  logic [DividendWidth-1:0] sell_room;
  logic [DividendWidth-1:0] buy_room;
  wide_t sell_room_less_one;
  wide_t buy_room_less_one;
  wide_t sell_room_less_limit;
  wide_t buy_room_less_limit;

  // the room itself is used only between 0 and lot x 65,536, below 2^32
  assign sell_room = DividendWidth'(wide_sum(cap_wide, ~net_wide, ~inflight_wide, '0, 2'd2));
  assign buy_room = DividendWidth'(wide_sum(cap_wide, net_wide, inflight_wide, '0, 2'd0));
  assign sell_room_less_one = wide_sum(cap_wide, ~net_wide, ~inflight_wide, '0, 2'd1);
  assign buy_room_less_one = wide_sum(cap_wide, net_wide, inflight_wide, '1, 2'd0);
  assign sell_room_less_limit = wide_sum(cap_wide, ~net_wide, ~inflight_wide, ~lot_scaled, 2'd3);
  assign buy_room_less_limit = wide_sum(cap_wide, net_wide, inflight_wide, ~lot_scaled, 2'd1);

  // side selects
  logic side_sell;
  logic reaches_band;
  logic saturated;
  logic room_none;
  logic room_full;
  logic [MagnitudeWidth-1:0] magnitude;
  logic [DividendWidth-1:0] room;
  logic [DividendWidth-1:0] dividend_limit;

  assign side_sell = negated[WideWidth-1];
  // below the saturation limit the magnitude fits 48 bits
  assign magnitude = side_sell ? effective : MagnitudeWidth'(negated);
  assign reaches_band = side_sell ? !sell_band[WideWidth-1] : !buy_band[WideWidth-1];
  assign saturated = side_sell ? !sell_limit[WideWidth-1] : !buy_limit[WideWidth-1];
  assign room_none = side_sell ? sell_room_less_one[WideWidth-1] : buy_room_less_one[WideWidth-1];
  assign room_full = side_sell ? !sell_room_less_limit[WideWidth-1] : !buy_room_less_limit[WideWidth-1];
  assign room = side_sell ? sell_room : buy_room;
  assign dividend_limit = {entry.lot, {FracBits{1'b0}}};

  typedef struct packed {
    logic [DividendWidth-1:0] dividend;
    logic [FracBits-1:0]      fraction;
    logic [DividendWidth-1:0] room;
    logic                     sell;
    logic                     skip;
    logic [LotWidth-1:0]      lot;
    btw_round_e               mode;
    logic [OrderCapWidth-1:0] order_cap;
  } operands_t;

  operands_t operands_2;
  logic [RecipWidth-1:0] recip_2;

  always_ff @(posedge clk) begin
    operands_2.dividend <= saturated ? dividend_limit : magnitude[FracBits+:DividendWidth];
    operands_2.fraction <= saturated ? '0 : magnitude[FracBits-1:0];
    operands_2.room <= room_none ? '0 : room_full ? dividend_limit : room;
    operands_2.sell <= side_sell;
    operands_2.skip <= hold || entry.lot == '0 || !reaches_band;
    operands_2.lot <= entry.lot;
    operands_2.mode <= entry.mode;
    operands_2.order_cap <= entry.order_cap;
    recip_2 <= entry.recip;
  end

  // quotients of the residual and of the headroom
  logic [QuotientWidth-1:0] round_quotient;
  logic [LotWidth-1:0] round_remainder;
  logic [QuotientWidth-1:0] cap_quotient;
  logic [LotWidth-1:0] cap_remainder;

  btw_lot_divide u_round_divide (
      .clk      (clk),
      .dividend (operands_2.dividend),
      .lot      (operands_2.lot),
      .recip    (recip_2),
      .quotient (round_quotient),
      .remainder(round_remainder)
  );

  btw_lot_divide u_cap_divide (
      .clk      (clk),
      .dividend (operands_2.room),
      .lot      (operands_2.lot),
      .recip    (recip_2),
      .quotient (cap_quotient),
      .remainder(cap_remainder)
  );

  // operands wait beside the dividers
  localparam int DivideStages = 4;

  operands_t waiting[DivideStages];

  always_ff @(posedge clk) begin
    waiting[0] <= operands_2;
    for (int i = 1; i < DivideStages; i++) waiting[i] <= waiting[i-1];
  end

  // order cap quantity
  logic [OrderQtyWidth-1:0] order_cap_qty;

  always_ff @(posedge clk) begin
    order_cap_qty <= waiting[DivideStages-2].order_cap * waiting[DivideStages-2].lot;
  end

  // rounding
  operands_t ready;
  logic [DividendWidth-1:0] rest;
  logic [DividendWidth-1:0] half_lot;
  logic round_up;

  assign ready = waiting[DivideStages-1];
  assign rest = {round_remainder, ready.fraction};
  assign half_lot = DividendWidth'({ready.lot, {FracBits - 1{1'b0}}});

  always_comb begin
    case (ready.mode)
      ROUND_NEAREST: round_up = rest >= half_lot;
      ROUND_AWAY: round_up = rest != '0;
      default: round_up = 1'b0;
    endcase
  end

  // Each candidate carries its quantity and its signed units. The negative
  // units are summed directly rather than negated after the sum, so that the
  // last stage only compares and selects.
  typedef struct packed {
    logic [QuotientWidth-1:0]          lots;
    logic [OrderQtyWidth-1:0]          qty;
    logic signed [OrderUnitsWidth-1:0] signed_qty;
  } candidate_t;

  typedef logic signed [OrderUnitsWidth-1:0] units_t;

  units_t dividend_units;
  units_t remainder_units;
  units_t lot_units;
  units_t room_units;
  units_t cap_remainder_units;
  units_t order_cap_units;
  candidate_t down;
  candidate_t up;
  candidate_t by_cap;
  candidate_t by_order_cap;

  assign dividend_units = units_t'(ready.dividend);
  assign remainder_units = units_t'(round_remainder);
  assign lot_units = units_t'(ready.lot);
  assign room_units = units_t'(ready.room);
  assign cap_remainder_units = units_t'(cap_remainder);
  assign order_cap_units = units_t'(order_cap_qty);

  assign down.lots = round_quotient;
  assign down.qty = ready.dividend - OrderQtyWidth'(round_remainder);
  assign down.signed_qty = ready.sell ? dividend_units - remainder_units
      : remainder_units - dividend_units;

  assign up.lots = round_quotient + 1'b1;
  assign up.qty = ready.dividend - OrderQtyWidth'(round_remainder) + OrderQtyWidth'(ready.lot);
  assign up.signed_qty = ready.sell ? dividend_units - remainder_units + lot_units
      : remainder_units - dividend_units - lot_units;

  assign by_cap.lots = cap_quotient;
  assign by_cap.qty = ready.room - OrderQtyWidth'(cap_remainder);
  assign by_cap.signed_qty = ready.sell ? room_units - cap_remainder_units
      : cap_remainder_units - room_units;

  assign by_order_cap.lots = QuotientWidth'(ready.order_cap);
  assign by_order_cap.qty = order_cap_qty;
  assign by_order_cap.signed_qty = ready.sell ? order_cap_units : -order_cap_units;

  candidate_t rounded_7;
  candidate_t by_cap_7;
  candidate_t by_order_cap_7;
  logic sell_7;
  logic skip_7;

  always_ff @(posedge clk) begin
    rounded_7 <= round_up ? up : down;
    by_cap_7 <= by_cap;
    by_order_cap_7 <= by_order_cap;
    sell_7 <= ready.sell;
    skip_7 <= ready.skip || (round_quotient == '0 && !round_up) || cap_quotient == '0
        || ready.order_cap == '0;
  end

  // smallest of the three
  logic rounded_first;
  logic order_cap_first;
  candidate_t chosen;

  assign rounded_first = rounded_7.lots <= by_order_cap_7.lots && rounded_7.lots <= by_cap_7.lots;
  assign order_cap_first = by_order_cap_7.lots <= by_cap_7.lots;
  assign chosen = rounded_first ? rounded_7 : order_cap_first ? by_order_cap_7 : by_cap_7;

  always_ff @(posedge clk) begin
    order <= !skip_7;
    sell <= !skip_7 && sell_7;
    lots <= skip_7 ? '0 : chosen.lots[LotWidth-1:0];
    qty <= skip_7 ? '0 : chosen.qty;
    order_units <= skip_7 ? '0 : chosen.signed_qty;
  end

endmodule
