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

    btw_tcp_view_if.ctrl  view,
    btw_tcp_cmd_if.ctrl   cmd,
    btw_tcp_evt_if.ctrl   evt,
    input btw_tcp_count_t count
);
endmodule
