module btw_tcp_rx_fifo_chk
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
#(
    localparam int AddrWidth = $clog2(RxFifoEntries)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     push,
    input btw_tcp_rx_entry_t                        push_entry,
    input logic              [RxFifoCountWidth-1:0] free,
    input logic              [       DataWidth-1:0] m_rx_tdata,
    input logic              [       KeepWidth-1:0] m_rx_tkeep,
    input logic                                     m_rx_tvalid,
    input logic                                     m_rx_tready,
    input logic                                     m_rx_tlast,
    input logic                                     m_rx_tuser,
    input logic              [       ConnWidth-1:0] m_rx_tdest,
    input logic              [         AddrWidth:0] wr_ptr,
    input logic              [         AddrWidth:0] rd_ptr
);

  localparam logic [RxFifoCountWidth-1:0] Capacity = RxFifoCountWidth'(RxFifoEntries);
  localparam longint PresentCycles = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the discard beat, then the entries in push order
  logic fresh;
  logic popped;
  logic was_reset;
  btw_tcp_rx_entry_t expected[$];
  longint pushed_at[$];
  longint cycle;

  function automatic logic [KeepWidth-1:0] keep_of(input logic [ByteCountWidth-1:0] bytes);
    return KeepWidth'((9'd2 << bytes) - 1'b1);
  endfunction

  assign popped = m_rx_tvalid && m_rx_tready && !fresh;

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
    if (!rst_n) begin
      cycle <= 0;
      fresh <= 1'b1;
      expected.delete();
      pushed_at.delete();
    end else begin
      cycle <= cycle + 1;
      if (m_rx_tvalid && m_rx_tready) fresh <= 1'b0;
      if (popped && expected.size() != 0) begin
        void'(expected.pop_front());
        void'(pushed_at.pop_front());
      end
      if (push) begin
        expected.push_back(push_entry);
        pushed_at.push_back(cycle);
      end
    end
  end

  // reset and the discard beat
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_rx_tvalid);

  a_discard_presented :
  assert property (fresh && !was_reset |-> m_rx_tvalid);

  a_discard_first :
  assert property (fresh && m_rx_tvalid |-> m_rx_tlast && m_rx_tuser && m_rx_tkeep == 8'h01
      && m_rx_tdest == '0 && m_rx_tdata == '0);

  a_hold :
  assert property (m_rx_tvalid && !m_rx_tready |=> m_rx_tvalid && $stable(
      {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tuser, m_rx_tdest}
  ));

  // room
  a_free :
  assert property (32'(free) == RxFifoEntries - expected.size());

  a_no_overwrite :
  assert property (push |-> wr_ptr - rd_ptr < (AddrWidth + 1)'(Capacity));

  // order, loss and duplication
  a_entry_exists :
  assert property (m_rx_tvalid && !fresh |-> expected.size() != 0);

  a_entry_order :
  assert property (m_rx_tvalid && !fresh && expected.size() != 0 |-> m_rx_tdata == expected[0].data
      && m_rx_tkeep == keep_of(
      expected[0].bytes
  ) && m_rx_tlast == expected[0].last && m_rx_tuser == expected[0].user &&
      m_rx_tdest == expected[0].dest);

  // every entry is presented by the third cycle after its push
  a_present :
  assert property (pushed_at.size() != 0 && cycle - pushed_at[0] >= PresentCycles |-> m_rx_tvalid);

endmodule
