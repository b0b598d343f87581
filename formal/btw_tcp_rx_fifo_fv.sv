module btw_tcp_rx_fifo_fv
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input btw_tcp_rx_entry_t push_entry,
    input logic              m_rx_tready,
    input logic              pick
);

  localparam int AddrWidth = $clog2(RxFifoEntries);
  localparam int RowWidth = AddrWidth - 1;
  localparam int OutDepth = 3;
  localparam logic [RxFifoCountWidth-1:0] Capacity = RxFifoCountWidth'(RxFifoEntries);

  logic [RxFifoCountWidth-1:0] free;
  logic [DataWidth-1:0] m_rx_tdata;
  logic [KeepWidth-1:0] m_rx_tkeep;
  logic m_rx_tvalid;
  logic m_rx_tlast;
  logic m_rx_tuser;
  logic [ConnWidth-1:0] m_rx_tdest;

  btw_tcp_rx_fifo dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_entry (push_entry),
      .free       (free),
      .m_rx_tdata (m_rx_tdata),
      .m_rx_tkeep (m_rx_tkeep),
      .m_rx_tvalid(m_rx_tvalid),
      .m_rx_tready(m_rx_tready),
      .m_rx_tlast (m_rx_tlast),
      .m_rx_tuser (m_rx_tuser),
      .m_rx_tdest (m_rx_tdest)
  );

  // the run starts in reset
  logic started = 1'b0;
  logic was_reset;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    was_reset <= !rst_n;
  end

  assume property (@(posedge clk) started || !rst_n);

  // the receive unit pushes only what its fit check found room for
  assume property (@(posedge clk) !rst_n || !push || free != '0);

  // beats at the port, the discard beat first
  logic fresh;
  logic moved;
  logic popped;

  assign moved  = m_rx_tvalid && m_rx_tready;
  assign popped = moved && !fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) fresh <= 1'b1;
    else if (moved) fresh <= 1'b0;
  end

  logic [RxFifoCountWidth-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + RxFifoCountWidth'(push) - RxFifoCountWidth'(popped);
  end

  // One pushed entry, chosen freely, is followed with the number of entries
  // ahead of it. It must leave as the beat that finds none ahead.
  logic tracking;
  btw_tcp_rx_entry_t tracked;
  logic [RxFifoCountWidth-1:0] ahead;
  logic [1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (popped && ahead == '0) tracking <= 1'b0;
      else if (popped) ahead <= ahead - 1'b1;
      if (age != 2'd3) age <= age + 1'b1;
    end else if (push && pick) begin
      tracking <= 1'b1;
      tracked  <= push_entry;
      ahead    <= held - RxFifoCountWidth'(popped);
      age      <= 2'd1;
    end
  end

  // reset and the discard beat
  assert property (@(posedge clk) !started || !was_reset || !m_rx_tvalid);
  assert property (@(posedge clk) !rst_n || was_reset || !fresh || m_rx_tvalid);
  assert property (@(posedge clk) !rst_n || !fresh || !m_rx_tvalid || m_rx_tlast && m_rx_tuser
      && m_rx_tkeep == 8'h01 && m_rx_tdest == '0 && m_rx_tdata == '0);

  // a presented beat holds until it moves
  logic stalled;
  logic [DataWidth+KeepWidth+ConnWidth+1:0] stalled_beat;

  always_ff @(posedge clk) begin
    stalled      <= rst_n && m_rx_tvalid && !m_rx_tready;
    stalled_beat <= {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tuser, m_rx_tdest};
  end

  assert property (@(posedge clk) !rst_n || !stalled || m_rx_tvalid
      && stalled_beat == {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tuser, m_rx_tdest});

  // room
  assert property (@(posedge clk) !rst_n || held <= Capacity);
  assert property (@(posedge clk) !rst_n || free == Capacity - held);
  assert property (@(posedge clk) !rst_n || !push
      || dut.wr_ptr - dut.rd_ptr < (AddrWidth + 1)'(RxFifoEntries));

  // order, loss and duplication
  assert property (@(posedge clk) !rst_n || fresh || !m_rx_tvalid || held != '0);
  assert property (@(posedge clk) !rst_n || !tracking || ahead < held);
  assert property (@(posedge clk) !rst_n || !tracking || !popped || ahead != '0
      || m_rx_tdata == tracked.data && m_rx_tdest == tracked.dest && m_rx_tlast == tracked.last
      && m_rx_tuser == tracked.user && m_rx_tkeep == KeepWidth'((9'd2 << tracked.bytes) - 1'b1));

  // an entry is presented by the third cycle after its push
  assert property (@(posedge clk) !rst_n || !tracking || age != 2'd3 || m_rx_tvalid);

  // how the unit holds that state, so that induction can start anywhere
  logic [AddrWidth:0] in_ram;
  logic [RxFifoCountWidth-1:0] in_out;
  logic [RxFifoCountWidth-1:0] ram_pos;
  logic [AddrWidth-1:0] ram_addr;
  logic [1:0] out_slot;
  btw_tcp_rx_entry_t out_word;
  logic [63:0] low_word;
  logic [63:0] high_word;

  assign in_ram   = dut.wr_ptr - dut.rd_ptr;
  assign in_out   = RxFifoCountWidth'(dut.out_count) + RxFifoCountWidth'(dut.rd_back);
  assign ram_pos  = ahead - in_out;
  assign ram_addr = dut.rd_ptr[AddrWidth-1:0] + AddrWidth'(ram_pos);
  assign out_slot = 2'((32'(dut.u_out.head) + 32'(ahead)) % OutDepth);

  always_comb begin
    case (out_slot)
      2'd0: out_word = dut.u_out.slots[0];
      2'd1: out_word = dut.u_out.slots[1];
      default: out_word = dut.u_out.slots[2];
    endcase
  end

  always_comb begin
    if (ram_addr[AddrWidth-1]) begin
      low_word  = dut.u_ram.g_macro.g_row[1].g_col[0].u_macro.mem[ram_addr[RowWidth-1:0]];
      high_word = dut.u_ram.g_macro.g_row[1].g_col[1].u_macro.mem[ram_addr[RowWidth-1:0]];
    end else begin
      low_word  = dut.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[ram_addr[RowWidth-1:0]];
      high_word = dut.u_ram.g_macro.g_row[0].g_col[1].u_macro.mem[ram_addr[RowWidth-1:0]];
    end
  end

  assert property (@(posedge clk) !rst_n || dut.used == held);
  assert property (@(posedge clk) !rst_n || dut.discard == fresh);
  assert property (@(posedge clk) !rst_n || dut.out_on == !was_reset);
  assert property (@(posedge clk) !rst_n || in_ram <= (AddrWidth + 1)'(RxFifoEntries));
  assert property (@(posedge clk) !rst_n || in_out <= RxFifoCountWidth'(OutDepth));
  assert property (@(posedge clk) !rst_n || held == RxFifoCountWidth'(in_ram) + in_out);
  assert property (@(posedge clk) !rst_n || 32'(dut.u_out.head) < OutDepth
      && 32'(dut.u_out.tail) < OutDepth);
  assert property (@(posedge clk) !rst_n || (32'(dut.u_out.head) + 32'(dut.out_count)) % OutDepth
      == 32'(dut.u_out.tail));
  assert property (@(posedge clk) !rst_n || !tracking || ahead >= dut.out_count
      || out_word == tracked);
  assert property (@(posedge clk) !rst_n || !tracking || ahead != dut.out_count || !dut.rd_back
      || dut.rd_data == tracked);
  assert property (@(posedge clk) !rst_n || !tracking || ahead < in_out
      || {high_word[7:0], low_word} == tracked);

  // reachability
  cover property (@(posedge clk) rst_n && tracking && popped && ahead == '0
      && held == RxFifoCountWidth'(4));

endmodule
