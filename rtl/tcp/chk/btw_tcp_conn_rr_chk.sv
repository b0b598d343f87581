module btw_tcp_conn_rr_chk #(
    parameter  int Width      = 8,
    localparam int IndexWidth = $clog2(Width)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     Width-1:0] request,
    input logic                  advance,
    input logic                  found,
    input logic [IndexWidth-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic taken;

  assign taken = advance && found;

  // grants
  a_found :
  assert property (found == (request != '0));

  a_grant_requested :
  assert property (found |-> 32'(grant) < Width && request[grant]);

  // While a requester waits, every other requester is served at most once,
  // so it is served by the Width-th grant taken.
  for (genvar i = 0; i < Width; i++) begin : g_requester
    logic [Width-1:0] served;
    logic [IndexWidth:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[i] || taken && 32'(grant) == i) begin
        served <= '0;
        passed <= '0;
      end else if (taken) begin
        served[grant] <= 1'b1;
        passed <= passed + 1'b1;
      end
    end

    a_served_once :
    assert property (request[i] && taken && 32'(grant) != i |-> !served[grant]);

    a_served_in_turn :
    assert property (request[i] && 32'(passed) >= Width - 1 |-> 32'(grant) == i);
  end

endmodule
