module btw_win_range
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic [  IdxWidth-1:0] start,
    input  logic [  OffWidth-1:0] length,
    output logic [WindowSize-1:0] mask
);

  logic [  OffWidth-1:0] stop;
  logic [WindowSize-1:0] from_start;
  logic [WindowSize-1:0] before_stop;

  assign stop = OffWidth'(start) + length;
  assign from_start = {WindowSize{1'b1}} << start;
  assign before_stop = ~({WindowSize{1'b1}} << stop[IdxWidth-1:0]);

  // a range that passes slot 511 wraps to slot 0
  assign mask = stop[IdxWidth] ? from_start | before_stop : from_start & before_stop;

endmodule
