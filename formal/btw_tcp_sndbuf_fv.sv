module btw_tcp_sndbuf_fv
  import btw_tcp_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               bufwr_valid,
    input logic            [BufAddrWidth-1:0] bufwr_addr,
    input logic            [ BufDataBits-1:0] bufwr_data,
    input logic                               resend_valid,
    input btw_tcp_resend_e                    resend_kind,
    input logic            [   ConnWidth-1:0] resend_conn,
    input logic            [    SeqWidth-1:0] resend_seq,
    input logic            [ MsgLenWidth-1:0] resend_length,
    input logic                               offer,
    input logic            [ SlotIdWidth-1:0] offer_slot
);

  btw_tcp_bufwr_if bufwr ();
  btw_tcp_resend_if resend ();
  btw_tcp_slot_if slot ();

  assign bufwr.valid = bufwr_valid;
  assign bufwr.addr = bufwr_addr;
  assign bufwr.data = bufwr_data;
  assign resend.valid = resend_valid;
  assign resend.kind = resend_kind;
  assign resend.conn_id = resend_conn;
  assign resend.seq = resend_seq;
  assign resend.length = resend_length;
  assign slot.offer = offer;
  assign slot.offer_slot = offer_slot;

  btw_tcp_count_t count;

  btw_tcp_sndbuf dut (
      .clk   (clk),
      .rst_n (rst_n),
      .bufwr (bufwr),
      .resend(resend),
      .slot  (slot),
      .count (count)
  );

  // the run starts in reset
  logic started = 1'b0;
  logic was_reset;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    was_reset <= !rst_n;
  end

  assume property (@(posedge clk) started || !rst_n);

  // the message unit holds its word until it is taken
  logic word_waiting;
  logic [BufAddrWidth-1:0] waiting_addr;
  logic [BufDataBits-1:0] waiting_data;

  always_ff @(posedge clk) begin
    word_waiting <= rst_n && bufwr.valid && !bufwr.ready;
    waiting_addr <= bufwr.addr;
    waiting_data <= bufwr.data;
  end

  assume property (@(posedge clk) !rst_n || !word_waiting || bufwr.valid
      && bufwr.addr == waiting_addr && bufwr.data == waiting_data);

  // write cycles alternate with read cycles from the first cycle after reset,
  // which is a read cycle
  logic write_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) write_cycle <= 1'b0;
    else write_cycle <= !write_cycle;
  end

  // the RAM port as the unit drives it
  logic ram_read;
  logic ram_write;
  logic [BufDataBits-1:0] stored;
  logic stored_single;
  logic stored_double;

  assign ram_read  = dut.u_ram.en && !dut.u_ram.write;
  assign ram_write = dut.u_ram.en && dut.u_ram.write;

  btw_secded_dec #(
      .DataWidth(BufDataBits)
  ) u_check (
      .code      (dut.u_ram.wdata),
      .data      (stored),
      .single_err(stored_single),
      .double_err(stored_double)
  );

  // ports closed in reset and the cycle after it
  assert property (@(posedge clk) !started || !was_reset || !bufwr.ready && !resend.ready);

  // a word is taken in write cycles only, and the RAM is read in the others
  assert property (@(posedge clk) !rst_n || bufwr.ready == write_cycle);
  assert property (@(posedge clk) !rst_n || !ram_read || !write_cycle);
  assert property (@(posedge clk) !rst_n || !ram_write || write_cycle);

  // every word taken is written whole at its address, and nothing else is
  assert property (@(posedge clk) !rst_n || ram_write == (bufwr.valid && bufwr.ready));
  assert property (@(posedge clk) !rst_n || !ram_write || dut.u_ram.addr == bufwr.addr
      && stored == bufwr.data && !stored_single && !stored_double);

  // reachability
  logic read_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) read_seen <= 1'b0;
    else if (ram_read) read_seen <= 1'b1;
  end

  cover property (@(posedge clk) rst_n && read_seen && ram_write);
  cover property (@(posedge clk) rst_n && slot.done);

endmodule
