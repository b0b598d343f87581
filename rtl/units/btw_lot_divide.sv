module btw_lot_divide
  import btw_pkg::*;
#(
    localparam int DividendWidth = LotWidth + FracBits,
    localparam int QuotientWidth = FracBits + 1
) (
    input  logic                     clk,
    input  logic [DividendWidth-1:0] dividend,
    input  logic [     LotWidth-1:0] lot,
    input  logic [   RecipWidth-1:0] recip,
    output logic [QuotientWidth-1:0] quotient,
    output logic [     LotWidth-1:0] remainder
);

  localparam int HalfWidth = DividendWidth / 2;
  localparam int RecipHighWidth = RecipWidth - HalfWidth;

  // the product never exceeds 2^48, so its bits above the quotient are dropped
  localparam int EstimateWidth = DividendWidth + QuotientWidth;

  // The remainder of the estimate is below 2 x lot, so the correction works
  // modulo 2^18 and its sign bit tells whether one more lot fits.
  localparam int RestWidth = LotWidth + 2;

  // partial products
  logic [HalfWidth+RecipHighWidth-1:0] high_high;
  logic [             2*HalfWidth-1:0] high_low;
  logic [HalfWidth+RecipHighWidth-1:0] low_high;
  logic [             2*HalfWidth-1:0] low_low;
  logic [               RestWidth-1:0] dividend_1;
  logic [                LotWidth-1:0] lot_1;

  always_ff @(posedge clk) begin
    high_high  <= dividend[DividendWidth-1:HalfWidth] * recip[RecipWidth-1:HalfWidth];
    high_low   <= dividend[DividendWidth-1:HalfWidth] * recip[HalfWidth-1:0];
    low_high   <= dividend[HalfWidth-1:0] * recip[RecipWidth-1:HalfWidth];
    low_low    <= dividend[HalfWidth-1:0] * recip[HalfWidth-1:0];
    dividend_1 <= dividend[RestWidth-1:0];
    lot_1      <= lot;
  end

  // estimate
  // verilator lint_off UNUSEDSIGNAL
  // the bits below the quotient only carry into it
  logic [EstimateWidth-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic [QuotientWidth-1:0] estimate;
  logic [RestWidth-1:0] dividend_2;
  logic [LotWidth-1:0] lot_2;

  assign product = EstimateWidth'({high_high, {2 * HalfWidth{1'b0}}})
      + EstimateWidth'({high_low, {HalfWidth{1'b0}}})
      + {low_high, {HalfWidth{1'b0}}}
      + EstimateWidth'(low_low);

  always_ff @(posedge clk) begin
    estimate   <= product[DividendWidth+:QuotientWidth];
    dividend_2 <= dividend_1;
    lot_2      <= lot_1;
  end

  // estimate times lot
  logic [RestWidth-1:0] multiple;
  logic [QuotientWidth-1:0] estimate_3;
  logic [RestWidth-1:0] dividend_3;
  logic [LotWidth-1:0] lot_3;

  always_ff @(posedge clk) begin
    multiple   <= RestWidth'(estimate * lot_2);
    estimate_3 <= estimate;
    dividend_3 <= dividend_2;
    lot_3      <= lot_2;
  end

  // Against recip = floor(2^32 / lot) and a dividend below 2^32 the estimate
  // is exact or one low, so one correction step makes it exact.
  logic [LotWidth-1:0] rest;
  logic [RestWidth-1:0] over;
  logic one_more;

  assign rest = LotWidth'(dividend_3 - multiple);
  assign over = dividend_3 - multiple - RestWidth'(lot_3);
  assign one_more = !over[RestWidth-1];

  always_ff @(posedge clk) begin
    quotient  <= one_more ? estimate_3 + 1'b1 : estimate_3;
    remainder <= one_more ? over[LotWidth-1:0] : rest;
  end

endmodule
