module btw_tcp_ctrl
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  HostAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  HostDataWidth-1:0] s_axil_wdata,
    input  logic [HostDataWidth/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [  HostAddrWidth-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [  HostDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    output logic irq,

    btw_tcp_view_if.ctrl view,
    btw_tcp_cmd_if.ctrl cmd,
    btw_tcp_evt_if.ctrl evt,
    input btw_tcp_count_t count
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int EventBits = $bits(btw_tcp_event_t);
  localparam int EvqCountWidth = $clog2(EvqDepth + 1);

  // every write is of the whole word
  // verilator lint_off UNUSEDSIGNAL
  logic [HostDataWidth/8-1:0] unused_wstrb;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_wstrb = s_axil_wstrb;

  // host port handshakes
  logic port_open;
  logic aw_held;
  logic w_held;
  logic read_busy;
  logic read_first;
  logic read_second;
  logic [HostAddrWidth-1:0] write_addr;
  logic [HostDataWidth-1:0] write_data;
  logic [HostAddrWidth-1:0] read_addr;
  logic write_apply;
  logic write_error;
  logic [HostDataWidth-1:0] read_data;
  logic read_error;

  // One write and one read at a time: a channel stays closed from its
  // handshake until the response has been taken.
  assign s_axil_awready = port_open && !aw_held && !s_axil_bvalid;
  assign s_axil_wready = port_open && !w_held && !s_axil_bvalid;
  assign s_axil_arready = port_open && !read_busy;

  assign write_apply = aw_held && w_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open     <= 1'b0;
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
      read_busy     <= 1'b0;
      read_first    <= 1'b0;
      read_second   <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
    end else begin
      port_open <= 1'b1;

      // write
      if (write_apply) begin
        aw_held       <= 1'b0;
        w_held        <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= write_error ? RespSlvErr : RespOkay;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
        if (s_axil_bready) s_axil_bvalid <= 1'b0;
      end

      // read, through the two stages of the read mux
      read_first  <= s_axil_arvalid && s_axil_arready;
      read_second <= read_first;
      if (s_axil_arvalid && s_axil_arready) read_busy <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_busy <= 1'b0;

      if (read_second) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= read_error ? RespSlvErr : RespOkay;
        s_axil_rdata  <= read_error ? '0 : read_data;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) write_data <= s_axil_wdata;
    if (s_axil_arvalid && s_axil_arready) read_addr <= s_axil_araddr;
  end

  // event queue
  logic evq_push;
  logic evq_full;
  logic evq_pop;
  logic evq_empty;
  logic [EventBits-1:0] evq_head_bits;
  // verilator lint_off UNUSEDSIGNAL
  // the depth is read by the checker only
  logic [EvqCountWidth-1:0] evq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic evq_lost;
  btw_tcp_event_t evq_head;

  // An event that finds the queue full is lost, even when a pop frees an
  // entry in the same cycle, so the queue is never pushed while full.
  assign evq_push = evt.valid && !evq_full;
  assign evq_lost = evt.valid && evq_full;

  btw_fifo #(
      .Width(EventBits),
      .Depth(EvqDepth)
  ) u_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evq_push),
      .push_data(evt.event_data),
      .full     (evq_full),
      .pop      (evq_pop),
      .pop_data (evq_head_bits),
      .empty    (evq_empty),
      .count    (evq_count)
  );

  assign evq_head = evq_empty ? '0 : evq_head_bits;

  // counters
  logic [NumCounters-1:0] count_bits;
  logic [NumCounters-1:0] counter_inc;
  logic [NumCounters-1:0][HostDataWidth-1:0] counters;

  assign count_bits = count;

  // counter i is the i-th field of the count struct, which is packed from the top
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    assign counter_inc[i] = count_bits[NumCounters-1-i];

    always_ff @(posedge clk) begin
      if (!rst_n) counters[i] <= '0;
      else if (counter_inc[i]) counters[i] <= counters[i] + 1'b1;
    end
  end

  // registers
  logic [1:0] irq_enable;
  logic evq_overflow;

  btw_tcp_ctrl_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (write_apply),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .write_error (write_error),
      .read_take   (read_first),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .read_error  (read_error),
      .view        (view),
      .cmd         (cmd),
      .evq_head    (evq_head),
      .evq_empty   (evq_empty),
      .evq_lost    (evq_lost),
      .evq_pop     (evq_pop),
      .counters    (counters),
      .irq_enable  (irq_enable),
      .evq_overflow(evq_overflow)
  );

  // interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) irq <= 1'b0;
    else irq <= (irq_enable[0] && !evq_empty) || (irq_enable[1] && evq_overflow);
  end

endmodule
