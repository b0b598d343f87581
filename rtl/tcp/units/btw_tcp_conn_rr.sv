module btw_tcp_conn_rr #(
    parameter  int Width      = 8,
    localparam int IndexWidth = $clog2(Width)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Width-1:0] request,
    input  logic                  advance,
    output logic                  found,
    output logic [IndexWidth-1:0] grant
);

  logic [IndexWidth-1:0] start;
  logic [Width-1:0] upper;
  logic found_upper;
  logic [IndexWidth-1:0] grant_upper;
  logic [IndexWidth-1:0] grant_any;

  // requests at or above the start, else the lowest of all
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      upper[i] = request[i] && IndexWidth'(i) >= start;
    end
    found_upper = |upper;
    found = |request;
    grant_upper = '0;
    grant_any = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (upper[i]) grant_upper = IndexWidth'(i);
      if (request[i]) grant_any = IndexWidth'(i);
    end
    grant = found_upper ? grant_upper : grant_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) start <= '0;
    else if (advance && found) start <= grant + 1'b1;
  end

endmodule
