module btw_ctrl_chk
  import btw_pkg::*;
#(
    localparam int PendingWidth = $clog2(CmdQueueDepth + 1),
    localparam int EvqCountWidth = $clog2(EvtQueueDepth + 1),
    localparam int Sources = 5,
    localparam int SourceCountWidth = 3,
    localparam int ArrivalCountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [HostAddrWidth-1:0] awaddr,
    input logic                     awvalid,
    input logic                     awready,
    input logic [HostDataWidth-1:0] wdata,
    input logic                     wvalid,
    input logic                     wready,
    input logic [              1:0] bresp,
    input logic                     bvalid,
    input logic                     bready,
    input logic [HostAddrWidth-1:0] araddr,
    input logic                     arvalid,
    input logic                     arready,
    input logic [HostDataWidth-1:0] rdata,
    input logic [              1:0] rresp,
    input logic                     rvalid,
    input logic                     rready,
    input logic                     irq,
    input logic                     kill,
    input logic                     arm,
    input logic                     clordid_write,
    input logic                     host_inhibit,

    input logic                            ses_valid,
    input logic                            ses_ready,
    input btw_ses_cmd_t                    ses_cmd,
    input logic                            opt_valid,
    input logic                            opt_ready,
    input logic                            opt_write,
    input logic           [OptIdWidth-1:0] opt_id,
    input btw_opt_entry_t                  opt_entry,
    input logic                            opt_rsp_valid,
    input logic                            host_op_valid,
    input logic                            host_op_ready,
    input btw_host_op_t                    host_op,
    input logic                            host_rsp_valid,

    input logic [     PendingWidth-1:0]                       cmd_pending,
    input logic                                               cmdq_full,
    input logic [    EvqCountWidth-1:0]                       evq_count,
    input logic                                               evq_admit,
    input logic                                               evq_pop,
    input logic                                               evq_head_valid,
    input logic [          Sources-1:0]                       source_valid,
    input logic [          Sources-1:0]                       source_push,
    input logic [          Sources-1:0]                       source_full,
    input logic [          Sources-1:0]                       source_pop,
    input logic [          Sources-1:0]                       source_empty,
    input logic [          Sources-1:0][SourceCountWidth-1:0] source_count,
    input logic                                               arrival_push,
    input logic                                               arrival_full,
    input logic [ArrivalCountWidth-1:0]                       arrival_count,
    input logic                                               pos_overflow,
    input logic                                               overflow_bit
);

  localparam logic [PendingWidth-1:0] CmdCapacity = CmdQueueDepth[PendingWidth-1:0];
  localparam logic [EvqCountWidth-1:0] EvqCapacity = EvtQueueDepth[EvqCountWidth-1:0];

  // ports closed in reset and the cycle after it
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("btw_ctrl_chk: host port open during or right after reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq, kill, arm, clordid_write, host_inhibit}
  ))
  else $error("btw_ctrl_chk: unknown control output");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ses_valid, opt_valid, host_op_valid}
  ))
  else $error("btw_ctrl_chk: unknown request valid");

  // host side of the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("btw_ctrl_chk: write address dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ))
  else $error("btw_ctrl_chk: write data dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("btw_ctrl_chk: read address dropped or changed before arready");

  // slave side of the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("btw_ctrl_chk: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("btw_ctrl_chk: read data dropped or changed before rready");

  // one outstanding write and one outstanding read
  logic write_open;
  logic read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (awvalid && awready) write_open <= 1'b1;
      else if (bvalid && bready) write_open <= 1'b0;
      if (arvalid && arready) read_open <= 1'b1;
      else if (rvalid && rready) read_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> write_open)
  else $error("btw_ctrl_chk: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_open)
  else $error("btw_ctrl_chk: read response without a read");

  // requests to the units
  assert property (@(posedge clk) disable iff (!rst_n) ses_valid && !ses_ready |=> ses_valid &&
      $stable(
      ses_cmd
  ))
  else $error("btw_ctrl_chk: session command dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) opt_valid && !opt_ready |=> opt_valid &&
      $stable(
      {opt_write, opt_id, opt_entry}
  ))
  else $error("btw_ctrl_chk: option request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) host_op_valid && !host_op_ready |=>
      host_op_valid && $stable(
      host_op
  ))
  else $error("btw_ctrl_chk: host op dropped or changed before ready");

  // responses only for requests that are still open
  logic opt_read_open;
  logic [UndWidth+1:0] host_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opt_read_open <= 1'b0;
      host_open     <= '0;
    end else begin
      if (opt_valid && opt_ready && !opt_write) opt_read_open <= 1'b1;
      else if (opt_rsp_valid) opt_read_open <= 1'b0;
      host_open <= host_open + (UndWidth + 2)'(host_op_valid && host_op_ready) -
          (UndWidth + 2)'(host_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) opt_rsp_valid |-> opt_read_open)
  else $error("btw_ctrl_chk: option response without an open read");

  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> host_open != '0)
  else $error("btw_ctrl_chk: host op response without an open op");

  // pulses
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !kill)
  else $error("btw_ctrl_chk: kill longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) arm |=> !arm)
  else $error("btw_ctrl_chk: arm longer than one cycle");

  // command queue
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pending <= CmdCapacity)
  else $error("btw_ctrl_chk: %0d commands queued", cmd_pending);

  assert property (@(posedge clk) disable iff (!rst_n) cmdq_full == (cmd_pending == CmdCapacity))
  else $error("btw_ctrl_chk: queue full flag disagrees with count %0d", cmd_pending);

  // event queue
  assert property (@(posedge clk) disable iff (!rst_n) evq_count <= EvqCapacity)
  else $error("btw_ctrl_chk: %0d events queued", evq_count);

  assert property (@(posedge clk) disable iff (!rst_n) evq_admit |-> evq_count < EvqCapacity)
  else $error("btw_ctrl_chk: event written into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) evq_pop && evq_count != '0 |-> evq_head_valid)
  else $error("btw_ctrl_chk: pop with %0d events queued and none at the head", evq_count);

  assert property (@(posedge clk) disable iff (!rst_n) irq == (evq_count != '0))
  else $error("btw_ctrl_chk: irq disagrees with the event count");

  for (genvar s = 0; s < Sources; s++) begin : g_source
    assert property (@(posedge clk) disable iff (!rst_n) source_push[s] && source_full[s] |->
        source_pop[s])
    else $error("btw_ctrl_chk: event FIFO of source %0d overflowed", s);

    assert property (@(posedge clk) disable iff (!rst_n) source_pop[s] |-> !source_empty[s])
    else $error("btw_ctrl_chk: event FIFO of source %0d drained while empty", s);
  end

  // every queued arrival mask still has an event waiting
  logic [ArrivalCountWidth-1:0] source_total;

  always_comb begin
    source_total = '0;
    for (int s = 0; s < Sources; s++) source_total += ArrivalCountWidth'(source_count[s]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) arrival_count <= source_total)
  else $error("btw_ctrl_chk: %0d arrival masks for %0d events", arrival_count, source_total);

  assert property (@(posedge clk) disable iff (!rst_n) !(arrival_push && arrival_full))
  else $error("btw_ctrl_chk: event arrival FIFO overflowed");

  // an event refused by its full source FIFO
  assert property (@(posedge clk) disable iff (!rst_n) (source_valid & ~source_push) != '0 |=>
      overflow_bit)
  else $error("btw_ctrl_chk: an event lost at a full source FIFO did not set the overflow status");

  // an event lost in the positions' own buffer
  assert property (@(posedge clk) disable iff (!rst_n) pos_overflow |=> overflow_bit)
  else $error("btw_ctrl_chk: position event overflow did not set the overflow status");

endmodule
