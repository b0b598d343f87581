module btw_tcp_rx_fifo
  import btw_tcp_pkg::*;
  import btw_tcp_rx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     push,
    input  btw_tcp_rx_entry_t                        push_entry,
    output logic              [RxFifoCountWidth-1:0] free,
    output logic              [       DataWidth-1:0] m_rx_tdata,
    output logic              [       KeepWidth-1:0] m_rx_tkeep,
    output logic                                     m_rx_tvalid,
    input  logic                                     m_rx_tready,
    output logic                                     m_rx_tlast,
    output logic                                     m_rx_tuser,
    output logic              [       ConnWidth-1:0] m_rx_tdest
);

  localparam int EntryWidth = $bits(btw_tcp_rx_entry_t);
  localparam int AddrWidth = $clog2(RxFifoEntries);
  localparam int OutDepth = 3;
  localparam int OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [RxFifoCountWidth-1:0] Capacity = RxFifoCountWidth'(RxFifoEntries);

  // entries pushed and not yet taken on m_rx, wherever they are
  logic [RxFifoCountWidth-1:0] used;
  logic                        take;
  logic                        discard;

  always_ff @(posedge clk) begin
    if (!rst_n) used <= '0;
    else used <= used + RxFifoCountWidth'(push) - RxFifoCountWidth'(take && !discard);
  end

  assign free = Capacity - used;

  // RAM
  logic              [      AddrWidth:0] wr_ptr;
  logic              [      AddrWidth:0] rd_ptr;
  logic                                  ram_empty;
  logic                                  rd_en;
  logic                                  rd_back;
  logic              [   EntryWidth-1:0] rd_data;

  // output queue, refilled from the RAM one read ahead
  logic                                  out_push;
  logic                                  out_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the read-ahead check uses the count
  logic                                  out_full;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  out_empty;
  logic              [OutCountWidth-1:0] out_count;
  btw_tcp_rx_entry_t                     out_head;

  assign ram_empty = wr_ptr == rd_ptr;
  assign rd_en = !ram_empty && 32'(out_count) + 32'(rd_back) < OutDepth;
  assign out_push = rd_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      rd_back <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (rd_en) rd_ptr <= rd_ptr + 1'b1;
      rd_back <= rd_en;
    end
  end

  btw_ram_1r1w #(
      .Depth(RxFifoEntries),
      .Width(EntryWidth)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr[AddrWidth-1:0]),
      .rd_data(rd_data),
      .wr_en  (push),
      .wr_addr(wr_ptr[AddrWidth-1:0]),
      .wr_data(push_entry)
  );

  btw_fifo #(
      .Width(EntryWidth),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(rd_data),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  // m_rx, led by the lone discard beat after every reset
  logic out_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_on  <= 1'b0;
      discard <= 1'b1;
    end else begin
      out_on <= 1'b1;
      if (take) discard <= 1'b0;
    end
  end

  assign m_rx_tvalid = out_on && (discard || !out_empty);
  assign take = m_rx_tvalid && m_rx_tready;
  assign out_pop = take && !discard;

  always_comb begin
    if (discard) begin
      m_rx_tdata = '0;
      m_rx_tkeep = 8'h01;
      m_rx_tlast = 1'b1;
      m_rx_tuser = 1'b1;
      m_rx_tdest = '0;
    end else begin
      m_rx_tdata = out_head.data;
      m_rx_tkeep = 8'hff >> (3'd7 - out_head.bytes);
      m_rx_tlast = out_head.last;
      m_rx_tuser = out_head.user;
      m_rx_tdest = out_head.dest;
    end
  end

endmodule
