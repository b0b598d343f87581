module btw_tx_layout
  import btw_pkg::*;
#(
    localparam int BeatWidth = $clog2(TplBeats)
) (
    input  logic                                clk,
    input  btw_field_cfg_t                      side,
    input  btw_field_cfg_t                      qty,
    input  btw_field_cfg_t                      clordid,
    input  btw_field_cfg_t                      instrument,
    input  logic           [          7:0]      length,
    output logic           [ TplBytes-1:0]      overlay,
    output logic           [ TplBytes-1:0][1:0] field,
    output logic           [ TplBytes-1:0][1:0] field_byte,
    output logic           [BeatWidth-1:0]      last_beat,
    output logic           [          7:0]      last_keep
);

  localparam int NumFields = 4;

  btw_field_cfg_t [NumFields-1:0] fields;
  logic [TplBytes-1:0] next_overlay;
  logic [TplBytes-1:0][1:0] next_field;
  logic [TplBytes-1:0][1:0] next_field_byte;
  // lengths run from 9 to 128, so only bits 6:3 of length minus one pick the last beat
  // verilator lint_off UNUSEDSIGNAL
  logic [7:0] length_less_one;
  // verilator lint_on UNUSEDSIGNAL

  // in write order, so a later field wins an overlapping byte
  assign fields = {instrument, clordid, qty, side};

  always_comb begin
    next_overlay = '0;
    next_field = '0;
    next_field_byte = '0;
    for (int i = 0; i < TplBytes; i++) begin
      for (int f = 0; f < NumFields; f++) begin
        int size;
        int position;
        size = f == 0 ? 1 : 4;
        position = i - int'(fields[f].offset);
        if (fields[f].enable && position >= 0 && position < size) begin
          next_overlay[i] = 1'b1;
          next_field[i] = 2'(f);
          next_field_byte[i] = fields[f].little_endian ? 2'(position) : 2'(size - 1 - position);
        end
      end
    end
  end

  assign length_less_one = length - 1'b1;

  // the template is static while armed, so this is a plain pipeline register
  always_ff @(posedge clk) begin
    overlay <= next_overlay;
    field <= next_field;
    field_byte <= next_field_byte;
    last_beat <= length_less_one[3+:BeatWidth];
    last_keep <= length[2:0] == '0 ? 8'hff : 8'hff >> (4'd8 - {1'b0, length[2:0]});
  end

endmodule
