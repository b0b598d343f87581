module btw_tcp_sndbuf_prop_chk
  import btw_tcp_pkg::*;
#(
    localparam int CodeWidth = BufDataBits + $clog2(BufDataBits + $clog2(BufDataBits + 1) + 1) + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bufwr_valid,
    input logic                    bufwr_ready,
    input logic [BufAddrWidth-1:0] bufwr_addr,
    input logic [ BufDataBits-1:0] bufwr_data,
    input logic                    ram_en,
    input logic                    ram_write,
    input logic [BufAddrWidth-1:0] ram_addr,
    input logic [   CodeWidth-1:0] ram_wdata
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // write cycles alternate with read cycles from the first cycle after reset,
  // which is a read cycle
  logic write_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) write_cycle <= 1'b0;
    else write_cycle <= !write_cycle;
  end

  logic [BufDataBits-1:0] stored;
  logic stored_single;
  logic stored_double;

  btw_secded_dec #(
      .DataWidth(BufDataBits)
  ) u_check (
      .code      (ram_wdata),
      .data      (stored),
      .single_err(stored_single),
      .double_err(stored_double)
  );

  // a word is taken in write cycles only, and the RAM is read in the others
  a_ready_in_write_cycles :
  assert property (bufwr_ready == write_cycle);

  a_read_in_read_cycles :
  assert property (ram_en && !ram_write |-> !write_cycle);

  a_write_in_write_cycles :
  assert property (ram_en && ram_write |-> write_cycle);

  // every word taken is written whole at its address, and nothing else is
  a_write_is_taken_word :
  assert property ((ram_en && ram_write) == (bufwr_valid && bufwr_ready));

  a_write_whole_word :
  assert property (ram_en && ram_write |-> ram_addr == bufwr_addr && stored == bufwr_data
      && !stored_single && !stored_double);

endmodule
