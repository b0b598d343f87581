module btw_tcp_conn_rr_fv #(
    parameter  int Width      = 8,
    localparam int IndexWidth = $clog2(Width)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     Width-1:0] request,
    input logic                  advance,
    input logic [IndexWidth-1:0] watch
);

  logic found;
  logic [IndexWidth-1:0] grant;

  btw_tcp_conn_rr #(
      .Width(Width)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .found  (found),
      .grant  (grant)
  );

  // the run starts in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || !rst_n);

  // one requester, chosen freely, is watched for the whole run
  logic [IndexWidth-1:0] watch_first;

  always_ff @(posedge clk) watch_first <= watch;

  assume property (@(posedge clk) !started || watch == watch_first);
  assume property (@(posedge clk) 32'(watch) < Width);

  // grants
  logic taken;

  assign taken = advance && found;

  assert property (@(posedge clk) !rst_n || found == (request != '0));
  assert property (@(posedge clk) !rst_n || !found || 32'(grant) < Width && request[grant]);

  // While the watched requester waits, every other requester is served at
  // most once, so it is served by the Width-th grant taken.
  logic [Width-1:0] served;
  logic [IndexWidth:0] passed;

  always_ff @(posedge clk) begin
    if (!rst_n || !request[watch] || taken && grant == watch) begin
      served <= '0;
      passed <= '0;
    end else if (taken) begin
      served[grant] <= 1'b1;
      passed <= passed + 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || !request[watch] || !taken || grant == watch
      || !served[grant]);
  assert property (@(posedge clk) !rst_n || !request[watch] || 32'(passed) < Width - 1
      || grant == watch);

  // reachability
  cover property (@(posedge clk) rst_n && taken && grant == watch && 32'(passed) == Width - 1);

endmodule
