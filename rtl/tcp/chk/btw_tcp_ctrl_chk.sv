module btw_tcp_ctrl_chk
  import btw_tcp_pkg::*;
#(
    localparam int EvqCountWidth = $clog2(EvqDepth + 1)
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

    input logic                                        write_apply,
    input logic                                        cmd_valid,
    input logic                                        tick,
    input logic [    TickWidth-1:0]                    tick_period,
    input logic [FrameLenWidth-1:0]                    max_frame,
    input logic [              1:0]                    irq_enable,
    input logic                                        evq_overflow,
    input logic                                        evq_push,
    input logic                                        evq_full,
    input logic                                        evq_empty,
    input logic [EvqCountWidth-1:0]                    evq_count,
    input logic                                        evt_valid,
    input logic [  NumCounters-1:0]                    counter_inc,
    input logic [  NumCounters-1:0][HostDataWidth-1:0] counters
);

  localparam logic [FrameLenWidth-1:0] MaxFrameMin = FrameLenWidth'(64);

  // host port closed in reset and the cycle after it
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("btw_tcp_ctrl_chk: host port open during or right after reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq, cmd_valid, tick}
  ))
  else $error("btw_tcp_ctrl_chk: unknown control output");

  // host side of the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("btw_tcp_ctrl_chk: write address dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ))
  else $error("btw_tcp_ctrl_chk: write data dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("btw_tcp_ctrl_chk: read address dropped or changed before arready");

  // slave side of the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("btw_tcp_ctrl_chk: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("btw_tcp_ctrl_chk: read data dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rresp != 2'b00 |-> rdata == '0)
  else $error("btw_tcp_ctrl_chk: refused read returned data");

  // one write and one read at a time
  logic aw_open;
  logic w_open;
  logic read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open   <= 1'b0;
      w_open    <= 1'b0;
      read_open <= 1'b0;
    end else begin
      if (awvalid && awready) aw_open <= 1'b1;
      else if (bvalid && bready) aw_open <= 1'b0;
      if (wvalid && wready) w_open <= 1'b1;
      else if (bvalid && bready) w_open <= 1'b0;
      if (arvalid && arready) read_open <= 1'b1;
      else if (rvalid && rready) read_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_open |-> !awready)
  else $error("btw_tcp_ctrl_chk: second write address taken before the response");

  assert property (@(posedge clk) disable iff (!rst_n) w_open |-> !wready)
  else $error("btw_tcp_ctrl_chk: second write data taken before the response");

  assert property (@(posedge clk) disable iff (!rst_n) read_open |-> !arready)
  else $error("btw_tcp_ctrl_chk: second read taken before the response");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open && w_open)
  else $error("btw_tcp_ctrl_chk: write response without address and data");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_open)
  else $error("btw_tcp_ctrl_chk: read response without a read");

  // a write is applied once, in the cycle after its last handshake
  assert property (@(posedge clk) disable iff (!rst_n) write_apply |-> aw_open && w_open && !bvalid)
  else $error("btw_tcp_ctrl_chk: write applied without its handshakes");

  assert property (@(posedge clk) disable iff (!rst_n) write_apply |=> bvalid && !write_apply)
  else $error("btw_tcp_ctrl_chk: write response not raised the cycle after the write");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> write_apply)
  else $error("btw_tcp_ctrl_chk: command outside a write");

  // counters step by one on their pulse and never otherwise
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counters[i] == $past(
        counters[i]
    ) + HostDataWidth'($past(
        counter_inc[i]
    )))
    else $error("btw_tcp_ctrl_chk: counter %0d moved by other than its pulse", i);
  end

  // event queue
  assert property (@(posedge clk) disable iff (!rst_n) !(evq_push && evq_full))
  else $error("btw_tcp_ctrl_chk: event queue written while full");

  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evq_full |-> evq_push)
  else $error("btw_tcp_ctrl_chk: event dropped with room in the queue");

  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && evq_full |=> evq_overflow)
  else $error("btw_tcp_ctrl_chk: lost event did not set the overflow status");

  assert property (@(posedge clk) disable iff (!rst_n) evq_empty == (evq_count == '0))
  else $error("btw_tcp_ctrl_chk: queue empty flag disagrees with count %0d", evq_count);

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      (irq_enable[0] && !evq_empty) || (irq_enable[1] && evq_overflow)
  ))
  else $error("btw_tcp_ctrl_chk: irq does not follow its enabled conditions");

  // tick and frame limit
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> $past(tick_period) != '0)
  else $error("btw_tcp_ctrl_chk: tick while TICK is zero");

  assert property (@(posedge clk) disable iff (!rst_n) max_frame >= MaxFrameMin)
  else $error("btw_tcp_ctrl_chk: MAX_FRAME %0d below its minimum", max_frame);

endmodule
